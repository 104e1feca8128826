// =============================================================================
// rw_cfl_tb.sv
// Unit testbench of the conflict unit
// =============================================================================

module rw_cfl_tb
  import rw_cfg_pkg::*;
  import rw_pkg::*;
;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int N_LINES = 8;
  localparam int RANDOM_CYCLES = 20000;
  localparam int DRAIN_CYCLES = 400;
  localparam int RESET_CYCLES = 3;

  // Cycles a pending wake may go unoffered. A lock handoff to a waiter goes
  // through the list read and may queue behind one more list job, and the
  // end of a run park follows the take by one cycle.
  localparam int SNP_WAKE_SLACK = 2;
  localparam int REQ_WAKE_SLACK = 4;

  // Edges after a release until the lock has reached the waiter, at most
  localparam int HANDOFF_EDGES = 3;

  // A tracker freed at commit reaches commit again five cycles later at the
  // earliest, through select and the engine stages
  localparam int REUSE_EDGES = 4;
  localparam int NO_TRK = -1;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------

  logic     clk;
  logic     rst_n;

  logic     cmp_vld;
  rw_addr_t cmp_addr;
  logic     cmp_hit;
  rw_trk_t  cmp_holder;
  logic     cmp_woke;
  logic     cmp_stale;
  logic     cmp_handoff;

  logic     op_vld;
  rw_trk_t  op_trk;
  rw_addr_t op_addr;
  logic     op_ins;
  logic     op_ins_holder;
  logic     op_wait;
  logic     op_park;
  logic     op_park_line;
  logic     op_park_run;
  rw_trk_t  op_on_trk;
  logic     op_rel;
  logic     op_wkp;
  logic     op_resend;
  logic     op_moved;
  logic     op_claim;

  logic     frel_vld;
  rw_trk_t  frel_trk;
  logic     list_busy;

  logic     wake_snp_vld;
  rw_trk_t  wake_snp_trk;
  logic     wake_snp_pop;
  logic     wake_req_vld;
  rw_trk_t  wake_req_trk;
  logic     wake_req_resend;
  logic     wake_req_moved;
  logic     wake_req_pop;
  logic     oq_room;
  logic     [N_TRK-1:0] lock_hold;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rw_cfl u_cfl (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_cmp_vld        (cmp_vld),
    .i_cmp_addr       (cmp_addr),
    .o_cmp_hit        (cmp_hit),
    .o_cmp_holder     (cmp_holder),
    .o_cmp_woke       (cmp_woke),
    .o_cmp_stale      (cmp_stale),
    .o_cmp_handoff    (cmp_handoff),
    .i_op_vld         (op_vld),
    .i_op_trk         (op_trk),
    .i_op_addr        (op_addr),
    .i_op_ins         (op_ins),
    .i_op_ins_holder  (op_ins_holder),
    .i_op_wait        (op_wait),
    .i_op_park        (op_park),
    .i_op_park_line   (op_park_line),
    .i_op_park_run    (op_park_run),
    .i_op_on_trk      (op_on_trk),
    .i_op_rel         (op_rel),
    .i_op_wkp         (op_wkp),
    .i_op_resend      (op_resend),
    .i_op_moved       (op_moved),
    .i_op_claim       (op_claim),
    .i_frel_vld       (frel_vld),
    .i_frel_trk       (frel_trk),
    .o_list_busy      (list_busy),
    .o_wake_snp_vld   (wake_snp_vld),
    .o_wake_snp_trk   (wake_snp_trk),
    .i_wake_snp_pop   (wake_snp_pop),
    .o_wake_req_vld   (wake_req_vld),
    .o_wake_req_trk   (wake_req_trk),
    .o_wake_req_resend(wake_req_resend),
    .o_wake_req_moved (wake_req_moved),
    .i_wake_req_pop   (wake_req_pop),
    .i_oq_room        (oq_room),
    .o_lock_hold      (lock_hold)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // CAM entries, lock and parking
  bit       act             [  N_TRK];
  rw_addr_t line            [  N_TRK];
  bit       hold            [  N_TRK];
  int       parked_on       [  N_TRK];
  bit       park_line       [  N_TRK];
  bit       park_run        [  N_TRK];

  // Retry queue of each line, oldest first
  int       queue           [N_LINES] [$];

  // Pending wakes, the cycle each was raised, and the snoops a waiter must
  // not overtake
  bit       pend_snp        [  N_TRK];
  bit       pend_req        [  N_TRK];
  bit       pend_rsd        [  N_TRK];
  bit       pend_mvd        [  N_TRK];
  int       must_follow     [  N_TRK] [$];

  rw_addr_t lines           [N_LINES];

  // Edge of the last release that handed a line to a waiter, and of the
  // last release of each tracker
  longint   handoff_edge    [N_LINES];
  longint   rel_edge        [  N_TRK];

  string    test_name;
  int       seed;
  longint   cycle;
  int       errors;
  int       snp_idle_run;
  int       req_idle_run;

  // Compare of the previous cycle, with the holder it must report from the
  // state before that cycle's edge
  bit       cmp_prev;
  rw_addr_t cmp_prev_addr;
  int       cmp_prev_holder;
  bit       cmp_prev_woke;
  bit       cmp_prev_handoff;

  // Wake pops as sampled by the design
  bit       s_snp_pop;
  int       s_snp_trk;
  bit       s_req_pop;
  int       s_req_trk;

  // Output queue room as registered by the design after this edge and
  // after the edge before
  bit       s_room;
  bit       room_now;
  bit       room_prev;

  // Takes of the previous edge, and the edge each park was made
  bit       d_snp_pop;
  int       d_snp_trk;
  bit       d_req_pop;
  int       d_req_trk;
  longint   park_edge       [  N_TRK];

  function automatic bit is_snp_kind(int t);
    return trk_kind(rw_trk_t'(t)) inside {KIND_SNP_OUT, KIND_SNP_IN};
  endfunction

  function automatic bit can_wait(int t);
    return trk_kind(rw_trk_t'(t)) inside {KIND_OTRK, KIND_ITRK};
  endfunction

  function automatic bit is_in_kind(int t);
    return trk_kind(rw_trk_t'(t)) == KIND_ITRK;
  endfunction

  // A parked inbound request is offered only when the picker saw room
  function automatic bit snp_offerable(int t);
    return pend_snp[t] && (!is_in_kind(t) || room_prev);
  endfunction

  function automatic bit can_park(int t);
    return trk_kind(rw_trk_t'(t)) != KIND_OTRK;
  endfunction

  function automatic int line_idx(rw_addr_t a);
    for (int i = 0; i < N_LINES; i++) begin
      if (lines[i] == a) return i;
    end
    return NO_TRK;
  endfunction

  function automatic int holder_of(rw_addr_t a);
    for (int t = 0; t < N_TRK; t++) begin
      if (act[t] && hold[t] && line[t] == a) return t;
    end
    return NO_TRK;
  endfunction

  function automatic bit in_handoff(rw_addr_t a, longint at);
    int l = line_idx(a);
    return l != NO_TRK && at > handoff_edge[l] && at <= handoff_edge[l] + longint'(HANDOFF_EDGES);
  endfunction

  function automatic bit pending(int t);
    return pend_snp[t] || pend_req[t] || pend_rsd[t];
  endfunction

  // A lock handoff or parked wake that select has not taken
  function automatic bit woke(int t);
    return pend_snp[t] || pend_req[t];
  endfunction

  function automatic bit queued(int t);
    for (int l = 0; l < N_LINES; l++) begin
      foreach (queue[l][i]) begin
        if (queue[l][i] == t) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int parked_count(int t);
    int n = 0;
    for (int p = 0; p < N_TRK; p++) begin
      if (parked_on[p] == t) n++;
    end
    return n;
  endfunction

  function automatic void fail(string what, string expected, string seen);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s seed=%0d cycle=%0d %s: expected %s, seen %s", test_name, seed, cycle, what,
               expected, seen);
    end
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < N_TRK; t++) begin
      act[t]       = 1'b0;
      hold[t]      = 1'b0;
      line[t]      = '0;
      parked_on[t] = NO_TRK;
      park_line[t] = 1'b0;
      park_run[t]  = 1'b0;
      pend_snp[t]  = 1'b0;
      pend_req[t]  = 1'b0;
      pend_rsd[t]  = 1'b0;
      pend_mvd[t]  = 1'b0;
      must_follow[t].delete();
      rel_edge[t] = -longint'(REUSE_EDGES) - 1;
    end
    for (int l = 0; l < N_LINES; l++) begin
      queue[l].delete();
      handoff_edge[l] = -longint'(HANDOFF_EDGES) - 1;
    end
    cmp_prev     = 1'b0;
    d_snp_pop    = 1'b0;
    d_req_pop    = 1'b0;
    snp_idle_run = 0;
    req_idle_run = 0;
    room_now     = 1'b1;
    room_prev    = 1'b1;
  endfunction

  // Parked entries, requests included, wake on the parked port, and lock
  // handoffs on the request port
  function automatic void raise_wake(int t, bit parked);
    if (parked || is_snp_kind(t)) begin
      pend_snp[t] = 1'b1;
    end else begin
      pend_req[t] = 1'b1;
    end
  endfunction

  function automatic void unpark(int p);
    parked_on[p] = NO_TRK;
    park_line[p] = 1'b0;
    park_run[p]  = 1'b0;
    raise_wake(p, 1'b1);
  endfunction

  // Everything parked on the holder is woken. The lock passes to the lowest
  // snoop parked there for the line, or else to the oldest waiter.
  function automatic void model_release(int t);
    int snoops     [$];
    int l;
    int s = NO_TRK;
    if (hold[t]) begin
      for (int p = 0; p < N_TRK && s == NO_TRK; p++) begin
        if (parked_on[p] == t && park_line[p] && is_snp_kind(p)) s = p;
      end
    end
    for (int p = 0; p < N_TRK; p++) begin
      if (parked_on[p] == t) begin
        unpark(p);
        if (is_snp_kind(p)) snoops.push_back(p);
      end
    end
    l = line_idx(line[t]);
    if (s != NO_TRK) begin
      hold[s] = 1'b1;
    end else if (hold[t] && l != NO_TRK && queue[l].size() != 0) begin
      int w = queue[l].pop_front();
      handoff_edge[l] = cycle;
      hold[w]         = 1'b1;
      raise_wake(w, 1'b0);
      must_follow[w] = snoops;
    end
    // A released tracker loses its pending wake and its offer
    pend_snp[t] = 1'b0;
    pend_req[t] = 1'b0;
    pend_rsd[t] = 1'b0;
    pend_mvd[t] = 1'b0;
    must_follow[t].delete();
    act[t]      = 1'b0;
    hold[t]     = 1'b0;
    rel_edge[t] = cycle;
  endfunction

  // A snoop entered as holder claims the lock of a request handed it, which
  // loses its handoff and goes back to the head of the line's waiters
  int claims;

  function automatic void model_claim(int s, int w);
    int l = line_idx(line[w]);
    claims++;
    hold[w]     = 1'b0;
    pend_req[w] = 1'b0;
    hold[s]     = 1'b1;
    queue[l].push_front(w);
  endfunction

  function automatic void model_wake_parked(int t);
    for (int p = 0; p < N_TRK; p++) begin
      if (parked_on[p] == t) unpark(p);
    end
  endfunction

  // A run park ends when select takes the target's wake
  function automatic void model_taken(int t);
    for (int p = 0; p < N_TRK; p++) begin
      if (parked_on[p] == t && park_run[p] && park_edge[p] != cycle) unpark(p);
    end
  endfunction

  // One clock edge, with the inputs as the design sampled them
  // A take ends the run parks on its tracker one edge later. A run park
  // committed in the cycle of the take sees the wake still pending and
  // parks.
  function automatic void model_step();
    bit target_woke = op_vld && woke(int'(op_on_trk));

    if (s_snp_pop) begin
      pend_snp[s_snp_trk] = 1'b0;
    end
    if (s_req_pop) begin
      pend_req[s_req_trk] = 1'b0;
      pend_rsd[s_req_trk] = 1'b0;
      pend_mvd[s_req_trk] = 1'b0;
      must_follow[s_req_trk].delete();
    end

    if (op_vld) begin
      int t = int'(op_trk);
      if (op_ins) begin
        act[t]  = 1'b1;
        line[t] = op_addr;
        hold[t] = op_ins_holder;
      end
      if (op_wait) queue[line_idx(op_addr)].push_back(t);
      if (op_park && op_park_run && !target_woke) begin
        raise_wake(t, 1'b1);
      end else if (op_park) begin
        parked_on[t] = int'(op_on_trk);
        park_line[t] = op_park_line;
        park_run[t]  = op_park_run;
        park_edge[t] = cycle;
      end
      if (op_rel) model_release(t);
      if (op_wkp) model_wake_parked(t);
      if (op_resend) begin
        pend_rsd[t] = 1'b1;
        pend_mvd[t] = 1'b0;
      end
      if (op_moved && pend_rsd[t]) pend_mvd[t] = 1'b1;
      if (op_claim) model_claim(t, int'(op_on_trk));
    end
    if (frel_vld) model_release(int'(frel_trk));

    if (d_snp_pop) model_taken(d_snp_trk);
    if (d_req_pop) model_taken(d_req_trk);
    d_snp_pop = s_snp_pop;
    d_snp_trk = s_snp_trk;
    d_req_pop = s_req_pop;
    d_req_trk = s_req_trk;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks, after every edge
  // ---------------------------------------------------------------------------

  // While a lock goes to a waiter the design still shows the released
  // holder and marks the result stale. A stale result is checked only for
  // being allowed.
  function automatic void check_compare();
    int h;
    if (!cmp_prev) return;
    h = cmp_prev_holder;
    if (cmp_stale === 1'b1) begin
      if (!in_handoff(cmp_prev_addr, cycle - 1)) begin
        fail($sformatf("o_cmp_stale for %010h", cmp_prev_addr), "0 (no handoff on the line)", "1");
      end
    end else if (cmp_stale !== 1'b0) begin
      fail($sformatf("o_cmp_stale for %010h", cmp_prev_addr), "0 or 1", $sformatf("%b", cmp_stale));
    end else if (cmp_hit !== (h != NO_TRK)) begin
      fail($sformatf("o_cmp_hit for %010h", cmp_prev_addr), $sformatf("%0d", h != NO_TRK),
           $sformatf("%b", cmp_hit));
    end else if (h != NO_TRK && int'(cmp_holder) != h) begin
      fail($sformatf("o_cmp_holder for %010h", cmp_prev_addr), $sformatf("%0d", h), $sformatf(
           "%0d", cmp_holder));
    end else if (cmp_woke !== cmp_prev_woke) begin
      fail($sformatf("o_cmp_woke for %010h", cmp_prev_addr), $sformatf("%0d", cmp_prev_woke),
           $sformatf("%b", cmp_woke));
    end else if (cmp_handoff !== cmp_prev_handoff) begin
      fail($sformatf("o_cmp_handoff for %010h", cmp_prev_addr), $sformatf("%0d", cmp_prev_handoff),
           $sformatf("%b", cmp_handoff));
    end
  endfunction

  function automatic void check_wakes();
    bit any_snp = 1'b0;
    bit any_req = 1'b0;
    for (int t = 0; t < N_TRK; t++) begin
      any_snp |= snp_offerable(t);
      any_req |= pend_req[t] || pend_rsd[t];
    end

    // Parked wakes. An inbound request must not hold the port while the
    // request queues have no room.
    if (wake_snp_vld) begin
      int t = int'(wake_snp_trk);
      if (!pend_snp[t]) begin
        fail("o_wake_snp_trk", "a pending snoop wake", $sformatf("tracker %0d", t));
      end else if (!snp_offerable(t)) begin
        fail("o_wake_snp_trk", "no inbound request while the queues have no room", $sformatf(
             "tracker %0d", t));
      end
      snp_idle_run = 0;
    end else if (any_snp) begin
      snp_idle_run++;
    end else begin
      snp_idle_run = 0;
    end

    // Request wakes and resends
    if (wake_req_vld) begin
      int t = int'(wake_req_trk);
      if (!(pend_req[t] || pend_rsd[t])) begin
        fail("o_wake_req_trk", "a pending request wake", $sformatf("tracker %0d", t));
      end else if (wake_req_resend !== pend_rsd[t]) begin
        fail($sformatf("o_wake_req_resend for tracker %0d", t), $sformatf("%b", pend_rsd[t]),
             $sformatf("%b", wake_req_resend));
      end else if (wake_req_moved !== (pend_rsd[t] && pend_mvd[t])) begin
        fail($sformatf("o_wake_req_moved for tracker %0d", t), $sformatf("%b",
             pend_rsd[t] && pend_mvd[t]), $sformatf("%b", wake_req_moved));
      end

      // While a snoop parked on the same release is pending, the snoop port
      // must be offering, or select could take the waiter first
      foreach (must_follow[t][i]) begin
        int p = must_follow[t][i];
        if (pend_snp[p] && !wake_snp_vld) begin
          fail($sformatf("wake order at waiter %0d", t), $sformatf(
               "a snoop wake offered while snoop %0d is pending", p), "none offered");
        end
      end
      req_idle_run = 0;
    end else if (any_req) begin
      req_idle_run++;
    end else begin
      req_idle_run = 0;
    end

    if (snp_idle_run > SNP_WAKE_SLACK) begin
      fail("o_wake_snp_vld", "1 (snoop wake pending)", "0");
      snp_idle_run = 0;
    end
    if (req_idle_run > REQ_WAKE_SLACK) begin
      fail("o_wake_req_vld", "1 (request wake pending)", "0");
      req_idle_run = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driving
  // ---------------------------------------------------------------------------

  task automatic idle_inputs();
    cmp_vld       = 1'b0;
    cmp_addr      = '0;
    op_vld        = 1'b0;
    op_trk        = '0;
    op_addr       = '0;
    op_ins        = 1'b0;
    op_ins_holder = 1'b0;
    op_wait       = 1'b0;
    op_park       = 1'b0;
    op_park_line  = 1'b0;
    op_park_run   = 1'b0;
    op_on_trk     = '0;
    op_rel        = 1'b0;
    op_wkp        = 1'b0;
    op_resend     = 1'b0;
    op_moved      = 1'b0;
    op_claim      = 1'b0;
    frel_vld      = 1'b0;
    frel_trk      = '0;
    wake_snp_pop  = 1'b0;
    wake_req_pop  = 1'b0;
  endtask

  // The stimulus hands each cycle to one process that samples, steps the
  // model and checks. A tick is only that handshake, because the tests call
  // it in over a hundred places and Verilator compiles a task body into
  // every caller.
  bit step_req;

  task automatic tick();
    step_req = 1'b1;
    wait (!step_req);
  endtask

  always begin
    wait (step_req);
    step_cycle();
    step_req = 1'b0;
  end

  task automatic step_cycle();
    #3;
    if (frel_vld && list_busy) begin
      fail("stimulus", "no fast release while the list port is busy", "a fast release");
    end
    s_snp_pop = wake_snp_pop && wake_snp_vld;
    s_snp_trk = int'(wake_snp_trk);
    s_req_pop = wake_req_pop && wake_req_vld;
    s_req_trk = int'(wake_req_trk);
    s_room    = oq_room;
    if (rst_n) begin
      cmp_prev        = cmp_vld;
      cmp_prev_addr   = cmp_addr;
      cmp_prev_holder = holder_of(cmp_addr);
      cmp_prev_woke   = cmp_prev_holder != NO_TRK && woke(cmp_prev_holder);
      cmp_prev_handoff = cmp_prev_holder != NO_TRK && pend_req[cmp_prev_holder];
    end
    @(posedge clk);
    if (rst_n) begin
      model_step();
      room_prev = room_now;
      room_now  = s_room;
    end
    #1;
    cycle++;
    idle_inputs();
    if (rst_n) begin
      check_compare();
      check_wakes();
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    model_reset();
    rst_n = 1'b1;
  endtask

  task automatic set_ins(int t, rw_addr_t a, bit as_holder);
    op_vld        = 1'b1;
    op_trk        = rw_trk_t'(t);
    op_addr       = a;
    op_ins        = 1'b1;
    op_ins_holder = as_holder;
  endtask

  task automatic set_wait(int t, int on);
    set_ins(t, line[on], 1'b0);
    op_wait   = 1'b1;
    op_on_trk = rw_trk_t'(on);
  endtask

  // A line park is on the holder of the snoop's own line, and a run park
  // ends when the holder's pending wake is taken
  task automatic set_park(int t, rw_addr_t a, int on, bit for_line = 1'b0, bit run = 1'b0);
    set_ins(t, a, 1'b0);
    op_park      = 1'b1;
    op_park_line = for_line;
    op_park_run  = run;
    op_on_trk    = rw_trk_t'(on);
  endtask

  task automatic set_claim(int t, int on);
    set_ins(t, line[on], 1'b1);
    op_claim  = 1'b1;
    op_on_trk = rw_trk_t'(on);
  endtask

  task automatic set_rel(int t);
    op_vld  = 1'b1;
    op_trk  = rw_trk_t'(t);
    op_addr = line[t];
    op_rel  = 1'b1;
  endtask

  // The engine holds a fast release while list jobs are queued
  task automatic wait_list_idle();
    int n = 0;
    while (list_busy && n < 8) begin
      tick();
      n++;
    end
  endtask

  // The engine keys nothing on a new holder before its handoff is done
  task automatic wait_handoff();
    repeat (HANDOFF_EDGES) tick();
  endtask

  task automatic set_cmp(rw_addr_t a);
    cmp_vld  = 1'b1;
    cmp_addr = a;
  endtask

  // Take every offered wake until none is left
  task automatic drain(int max_cycles);
    oq_room = 1'b1;
    for (int i = 0; i < max_cycles; i++) begin
      if (!wake_snp_vld && !wake_req_vld) begin
        bit any = 1'b0;
        for (int t = 0; t < N_TRK; t++) any |= pending(t);
        if (!any) return;
      end
      wake_snp_pop = wake_snp_vld;
      wake_req_pop = wake_req_vld;
      tick();
    end
    fail("drain", "no pending wake", "wakes left");
  endtask

  task automatic expect_holder(rw_addr_t a, int h);
    set_cmp(a);
    tick();
    if (holder_of(a) != h) begin
      fail($sformatf("model holder of %010h", a), $sformatf("%0d", h), $sformatf("%0d", holder_of(a)
           ));
    end
  endtask

  // Pop the offered request wake, which must be the given tracker
  task automatic take_req_wake(int t, bit resend);
    int n = 0;
    while (!wake_req_vld && n < 4) begin
      tick();
      n++;
    end
    if (!wake_req_vld || int'(wake_req_trk) != t || wake_req_resend != resend) begin
      fail("request wake", $sformatf("tracker %0d resend %0d", t, resend), wake_req_vld ? $sformatf(
           "tracker %0d resend %0d", wake_req_trk, wake_req_resend) : "none");
    end
    wake_req_pop = wake_req_vld;
    tick();
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  function automatic int trk_of(rw_kind_e kind, int n);
    case (kind)
      KIND_OTRK:    return OTRK_BASE + n;
      KIND_ITRK:    return ITRK_BASE + n;
      KIND_SNP_OUT: return SNP_OUT_BASE + n;
      default:      return SNP_IN_BASE + n;
    endcase
  endfunction

  // Holder found, entries without the lock not reported
  task automatic test_cam_hit();
    int h = trk_of(KIND_ITRK, 3);
    int s = trk_of(KIND_SNP_IN, 1);

    expect_holder(lines[0], NO_TRK);
    set_ins(h, lines[0], 1'b1);
    tick();
    expect_holder(lines[0], h);
    expect_holder(lines[1], NO_TRK);

    // Lines that differ in one address bit only
    set_ins(trk_of(KIND_OTRK, 0), lines[1], 1'b1);
    tick();
    expect_holder(lines[1], trk_of(KIND_OTRK, 0));
    expect_holder(lines[0], h);

    set_park(s, lines[2], h);
    tick();
    expect_holder(lines[2], NO_TRK);

    set_rel(h);
    tick();
    expect_holder(lines[0], NO_TRK);
    drain(10);

    // Highest and lowest tracker IDs
    set_rel(0);
    tick();
    set_ins(N_TRK - 1, lines[3], 1'b1);
    tick();
    set_ins(0, lines[4], 1'b1);
    tick();
    expect_holder(lines[3], N_TRK - 1);
    expect_holder(lines[4], 0);
  endtask

  // The result in lookup is the state before the edge that ends the compare
  // cycle, so it leaves out the insert and keeps the holder released in that
  // cycle
  task automatic test_cam_same_cycle();
    int a = trk_of(KIND_ITRK, 0);
    int b = trk_of(KIND_OTRK, 5);

    set_ins(a, lines[0], 1'b1);
    set_cmp(lines[0]);
    tick();
    set_ins(b, lines[1], 1'b1);
    set_cmp(lines[1]);
    tick();
    set_rel(a);
    set_cmp(lines[0]);
    tick();
    wait_list_idle();
    frel_vld = 1'b1;
    frel_trk = rw_trk_t'(b);
    set_cmp(lines[1]);
    tick();
    expect_holder(lines[0], NO_TRK);
  endtask

  // The lock passes to the waiters in arrival order
  task automatic test_lock_handoff();
    int h = trk_of(KIND_ITRK, 10);
    int w                         [4];
    w[0] = trk_of(KIND_ITRK, 2);
    w[1] = trk_of(KIND_OTRK, 7);
    w[2] = trk_of(KIND_ITRK, 0);
    w[3] = trk_of(KIND_OTRK, 1);

    set_ins(h, lines[5], 1'b1);
    tick();
    for (int i = 0; i < 4; i++) begin
      set_wait(w[i], h);
      set_cmp(lines[5]);
      tick();
    end
    expect_holder(lines[5], h);

    set_rel(h);
    tick();
    for (int i = 0; i < 4; i++) begin
      take_req_wake(w[i], 1'b0);
      expect_holder(lines[5], w[i]);
      set_rel(w[i]);
      tick();
    end
    expect_holder(lines[5], NO_TRK);
  endtask

  // At a release the lowest snoop parked on the holder for its line takes
  // the lock and the retry queue, the other parked snoops are woken, and the
  // waiter gets the lock only when that snoop releases it
  task automatic test_parked_first();
    int h = trk_of(KIND_ITRK, 4);
    int w = trk_of(KIND_ITRK, 5);
    int s                        [3];
    s[0] = trk_of(KIND_SNP_IN, 0);
    s[1] = trk_of(KIND_SNP_OUT, 1);
    s[2] = trk_of(KIND_SNP_IN, N_SNP_IN - 1);

    set_ins(h, lines[2], 1'b1);
    tick();
    set_wait(w, h);
    tick();
    for (int i = 0; i < 3; i++) begin
      set_park(s[i], lines[2], h, 1'b1);
      tick();
    end

    set_rel(h);
    tick();
    expect_holder(lines[2], s[1]);
    for (int i = 0; i < 12; i++) begin
      wake_snp_pop = wake_snp_vld;
      tick();
    end
    for (int i = 0; i < 3; i++) begin
      if (pend_snp[s[i]]) fail($sformatf("snoop %0d wake", s[i]), "taken", "still pending");
    end
    if (wake_req_vld)
      fail("request wake while the snoop holds the line", "none", $sformatf(
           "tracker %0d", wake_req_trk));

    set_rel(s[1]);
    tick();
    take_req_wake(w, 1'b0);
    expect_holder(lines[2], w);
  endtask

  // A snoop parked until the holder's wake is taken, and a woken snoop that
  // takes a free line
  task automatic test_park_run();
    int h = trk_of(KIND_OTRK, 2);
    int w = trk_of(KIND_OTRK, 3);
    int s0 = trk_of(KIND_SNP_IN, 1);
    int s1 = trk_of(KIND_SNP_IN, 2);

    set_ins(h, lines[1], 1'b1);
    tick();
    set_wait(w, h);
    tick();
    set_rel(h);
    tick();

    // The waiter holds the line with its wake pending
    wait_handoff();
    expect_holder(lines[1], w);
    set_park(s0, lines[1], w, 1'b1, 1'b1);
    tick();
    repeat (3) tick();
    if (pend_snp[s0] || parked_on[s0] != w) fail("run park", "parked on the waiter", "woken");
    take_req_wake(w, 1'b0);
    tick();
    if (!pend_snp[s0]) fail("run park after the waiter's wake", "snoop woken", "still parked");

    // Target already taken its wake: woken at once
    set_park(s1, lines[1], w, 1'b1, 1'b1);
    tick();
    if (!pend_snp[s1]) fail("run park on a run holder", "snoop woken", "parked");
    drain(10);

    // A woken snoop whose line has no holder enters as holder
    set_rel(w);
    tick();
    expect_holder(lines[1], NO_TRK);
    set_ins(s0, lines[1], 1'b1);
    tick();
    expect_holder(lines[1], s0);
    set_rel(s0);
    tick();
    set_rel(s1);
    tick();
    expect_holder(lines[1], NO_TRK);
  endtask

  // A handoff offer that select leaves waiting keeps the new holder woken,
  // for the compare and for a run park
  task automatic test_woke_offer();
    int h = trk_of(KIND_ITRK, 8);
    int w = trk_of(KIND_ITRK, 9);
    int s = trk_of(KIND_SNP_IN, 1);

    set_ins(h, lines[3], 1'b1);
    tick();
    set_wait(w, h);
    tick();
    set_rel(h);
    tick();
    wait_handoff();

    repeat (12) begin
      set_cmp(lines[3]);
      tick();
    end
    if (!wake_req_vld || int'(wake_req_trk) != w) begin
      fail("handoff offer", $sformatf("tracker %0d", w), wake_req_vld ? $sformatf(
           "tracker %0d", wake_req_trk) : "none");
    end

    set_park(s, lines[3], w, 1'b1, 1'b1);
    tick();
    repeat (4) tick();
    if (parked_on[s] != w) fail("run park on a waiting handoff", "parked", "woken");
    take_req_wake(w, 1'b0);
    tick();
    if (!pend_snp[s]) fail("run park after the handoff is taken", "snoop woken", "still parked");
  endtask

  // Release on the second port, alongside an operation on another line
  task automatic test_frel_port();
    int h0 = trk_of(KIND_OTRK, 3);
    int w0 = trk_of(KIND_OTRK, 4);
    int h1 = trk_of(KIND_ITRK, 6);
    int w1 = trk_of(KIND_ITRK, 7);
    int p = trk_of(KIND_SNP_IN, 2);

    set_ins(h0, lines[0], 1'b1);
    tick();
    set_wait(w0, h0);
    tick();
    set_ins(h1, lines[1], 1'b1);
    tick();
    set_park(p, lines[1], h1);
    tick();

    // Fast release of one holder and an append on the other line together
    wait_list_idle();
    set_wait(w1, h1);
    frel_vld = 1'b1;
    frel_trk = rw_trk_t'(h0);
    tick();
    expect_holder(lines[1], h1);
    take_req_wake(w0, 1'b0);

    // Fast release and commit release on two lines together
    wait_list_idle();
    frel_vld = 1'b1;
    frel_trk = rw_trk_t'(h1);
    set_rel(w0);
    tick();
    expect_holder(lines[0], NO_TRK);
    drain(10);
    expect_holder(lines[1], w1);
  endtask

  // Resend raises a marked request wake and nothing else
  // A resend pending or on offer is marked when its outbound tracker moves.
  // A new resend, a take and a release clear the mark, and a move without a
  // pending resend marks nothing.
  task automatic set_moved(int t);
    op_vld   = 1'b1;
    op_trk   = rw_trk_t'(t);
    op_addr  = line[t];
    op_moved = 1'b1;
  endtask

  task automatic set_resend(int t);
    op_vld    = 1'b1;
    op_trk    = rw_trk_t'(t);
    op_addr   = line[t];
    op_resend = 1'b1;
  endtask

  task automatic expect_offer(string what, int t, bit moved);
    int n = 0;
    while (!wake_req_vld && n < 4) begin
      tick();
      n++;
    end
    if (!wake_req_vld || int'(wake_req_trk) != t || !wake_req_resend || wake_req_moved != moved)
      fail(what, $sformatf("resend of tracker %0d, moved %0d", t, moved), wake_req_vld ?
           $sformatf("tracker %0d resend %0d moved %0d", wake_req_trk, wake_req_resend,
           wake_req_moved) : "none");
  endtask

  task automatic test_resend_moved();
    int o = trk_of(KIND_OTRK, 10);

    set_ins(o, lines[8], 1'b1);
    tick();

    // Marked while pending, then while on offer
    set_resend(o);
    tick();
    set_moved(o);
    tick();
    expect_offer("resend moved while pending", o, 1'b1);
    wake_req_pop = 1'b1;
    tick();
    set_resend(o);
    tick();
    expect_offer("new resend", o, 1'b0);
    set_moved(o);
    tick();
    expect_offer("resend moved on offer", o, 1'b1);

    // Taken in the cycle of the move, so only lookup can mark it
    wake_req_pop = 1'b1;
    set_moved(o);
    tick();
    set_resend(o);
    tick();
    expect_offer("resend after a move in the cycle of the take", o, 1'b0);
    wake_req_pop = 1'b1;
    tick();

    // A move with no resend pending marks nothing
    set_moved(o);
    tick();
    set_resend(o);
    tick();
    expect_offer("resend after a move without one pending", o, 1'b0);

    // A release drops the resend and its mark
    set_moved(o);
    tick();
    set_rel(o);
    tick();
    repeat (4) tick();
    if (wake_req_vld) fail("offer after release", "none", $sformatf("tracker %0d", wake_req_trk));
  endtask

  task automatic test_resend();
    int r = trk_of(KIND_ITRK, 9);
    int o = trk_of(KIND_OTRK, 9);

    set_ins(r, lines[6], 1'b1);
    op_resend = 1'b1;
    tick();
    take_req_wake(r, 1'b1);
    expect_holder(lines[6], r);

    set_ins(o, lines[7], 1'b1);
    tick();
    op_vld    = 1'b1;
    op_trk    = rw_trk_t'(o);
    op_addr   = lines[7];
    op_resend = 1'b1;
    tick();
    take_req_wake(o, 1'b1);
    repeat (4) tick();
  endtask

  // Wake of parked entries without a release keeps the lock
  task automatic test_wake_parked();
    int h = trk_of(KIND_ITRK, 1);
    int w = trk_of(KIND_ITRK, 2);
    int v = trk_of(KIND_ITRK, 3);
    int s = trk_of(KIND_SNP_IN, 3);

    set_ins(h, lines[3], 1'b1);
    tick();
    set_wait(w, h);
    tick();

    // A request and a snoop parked on the holder as victim owner
    set_park(v, lines[4], h);
    tick();
    set_park(s, lines[4], h);
    tick();

    op_vld  = 1'b1;
    op_trk  = rw_trk_t'(h);
    op_addr = lines[3];
    op_wkp  = 1'b1;
    tick();
    drain(10);
    expect_holder(lines[3], h);
    set_rel(h);
    tick();
    take_req_wake(w, 1'b0);
  endtask

  // Many wakes at once, taken under back-pressure, each exactly once
  task automatic test_wake_pops();
    int h = trk_of(KIND_ITRK, 20);
    int n = 0;

    set_ins(h, lines[0], 1'b1);
    tick();
    for (int i = 0; i < N_SNP_IN; i++) begin
      set_park(trk_of(KIND_SNP_IN, i), lines[0], h);
      tick();
    end
    for (int i = 0; i < N_SNP_OUT; i++) begin
      set_park(trk_of(KIND_SNP_OUT, i), lines[0], h);
      tick();
    end
    for (int i = 0; i < 6; i++) begin
      set_park(trk_of(KIND_ITRK, i), lines[1], h);
      tick();
    end
    set_rel(h);
    tick();

    for (int i = 0; i < 200; i++) begin
      bit any = 1'b0;
      for (int t = 0; t < N_TRK; t++) any |= pending(t);
      if (!any) break;
      wake_snp_pop = wake_snp_vld && ($urandom_range(2) == 0);
      wake_req_pop = wake_req_vld && ($urandom_range(1) == 0);
      n += int'(wake_snp_pop) + int'(wake_req_pop);
      tick();
    end
    if (n != N_SNP_IN + N_SNP_OUT + 6) begin
      fail("wakes taken", $sformatf("%0d", N_SNP_IN + N_SNP_OUT + 6), $sformatf("%0d", n));
    end
    repeat (4) tick();
  endtask

  // Reset in mid-traffic clears locks and wakes, and the first cycle after
  // reset accepts an operation
  task automatic test_reset();
    int h = trk_of(KIND_ITRK, 0);
    int w = trk_of(KIND_ITRK, 1);

    set_ins(h, lines[0], 1'b1);
    tick();
    set_wait(w, h);
    tick();
    set_park(trk_of(KIND_SNP_IN, 0), lines[0], h);
    tick();
    set_rel(h);
    tick();
    do_reset();

    set_ins(w, lines[0], 1'b1);
    tick();
    expect_holder(lines[0], w);
    repeat (4) tick();
  endtask

  // A release of the entry that the offer picker chooses in the same cycle
  // leaves the offer empty for one cycle, and the next pending entry follows
  task automatic test_rel_pick();
    int h = trk_of(KIND_ITRK, 1);
    int p                        [3];
    int r                        [3];
    for (int i = 0; i < 3; i++) begin
      p[i] = trk_of(KIND_SNP_IN, i);
      r[i] = trk_of(KIND_OTRK, 4 + i);
    end

    // Parked port
    set_ins(h, lines[0], 1'b1);
    tick();
    for (int i = 0; i < 3; i++) begin
      set_park(p[i], lines[1], h);
      tick();
    end
    op_vld  = 1'b1;
    op_trk  = rw_trk_t'(h);
    op_addr = lines[0];
    op_wkp  = 1'b1;
    tick();
    tick();
    if (!wake_snp_vld || int'(wake_snp_trk) != p[0]) begin
      fail("parked offer", $sformatf("tracker %0d", p[0]), wake_snp_vld ? $sformatf(
           "tracker %0d", wake_snp_trk) : "none");
    end
    wake_snp_pop = 1'b1;
    set_rel(p[1]);
    tick();
    if (wake_snp_vld) begin
      fail("parked offer after its pick was released", "none", $sformatf("tracker %0d", wake_snp_trk
           ));
    end
    tick();
    if (!wake_snp_vld || int'(wake_snp_trk) != p[2]) begin
      fail("parked offer", $sformatf("tracker %0d", p[2]), wake_snp_vld ? $sformatf(
           "tracker %0d", wake_snp_trk) : "none");
    end
    drain(10);

    // Request port, with resends
    for (int i = 0; i < 3; i++) begin
      set_ins(r[i], lines[2+i], 1'b1);
      tick();
    end
    for (int i = 0; i < 3; i++) begin
      op_vld    = 1'b1;
      op_trk    = rw_trk_t'(r[i]);
      op_addr   = lines[2+i];
      op_resend = 1'b1;
      tick();
    end
    take_req_wake(r[0], 1'b1);
    if (!wake_req_vld || int'(wake_req_trk) != r[1]) begin
      fail("request offer", $sformatf("tracker %0d", r[1]), wake_req_vld ? $sformatf(
           "tracker %0d", wake_req_trk) : "none");
    end
    set_rel(r[2]);
    wake_req_pop = 1'b1;
    tick();
    if (wake_req_vld) begin
      fail("request offer after its pick was released", "none", $sformatf(
           "tracker %0d", wake_req_trk));
    end
    repeat (2) tick();
    if (wake_req_vld) begin
      fail("request offer of a released tracker", "none", $sformatf("tracker %0d", wake_req_trk));
    end
  endtask

  // A release that follows the wait on its holder by one cycle, with both
  // list jobs queued, and a wait and a fast release queued in one cycle
  task automatic test_rel_new_waiter();
    int h = trk_of(KIND_ITRK, 6);
    int w1 = trk_of(KIND_OTRK, 2);
    int w2 = trk_of(KIND_ITRK, 7);
    int h2 = trk_of(KIND_OTRK, 3);
    int w3 = trk_of(KIND_OTRK, 9);

    set_ins(h, lines[1], 1'b1);
    tick();
    set_wait(w1, h);
    tick();
    set_rel(h);
    tick();
    take_req_wake(w1, 1'b0);
    expect_holder(lines[1], w1);

    set_ins(h2, lines[2], 1'b1);
    tick();
    set_wait(w3, h2);
    tick();
    wait_list_idle();

    // Two jobs in one cycle fill the job queue, and a third follows
    set_wait(w2, w1);
    frel_vld = 1'b1;
    frel_trk = rw_trk_t'(h2);
    tick();
    set_rel(w1);
    tick();
    wait_handoff();
    wait_list_idle();
    expect_holder(lines[1], w2);
    expect_holder(lines[2], w3);
    drain(20);
    set_rel(w2);
    tick();
    set_rel(w3);
    tick();
    expect_holder(lines[1], NO_TRK);
    expect_holder(lines[2], NO_TRK);
  endtask

  // Every request tracker waits on one holder and every snoop entry is line
  // parked on it. The lowest snoop takes the lock with the whole queue, and
  // the waiters then get the lock in arrival order.
  task automatic test_full_queues();
    int h = trk_of(KIND_ITRK, N_ITRK - 1);
    int w                                 [$];
    int s = SNP_OUT_BASE;

    set_ins(h, lines[6], 1'b1);
    tick();
    for (int t = 0; t < SNP_OUT_BASE; t++) begin
      if (t == h) continue;
      w.push_back(t);
      set_wait(t, h);
      tick();
    end
    for (int t = SNP_OUT_BASE; t < N_TRK; t++) begin
      set_park(t, lines[6], h, 1'b1);
      tick();
    end
    expect_holder(lines[6], h);

    set_rel(h);
    tick();
    expect_holder(lines[6], s);
    drain(40);
    set_rel(s);
    tick();
    foreach (w[i]) begin
      take_req_wake(w[i], 1'b0);
      expect_holder(lines[6], w[i]);
      set_rel(w[i]);
      tick();
    end
    expect_holder(lines[6], NO_TRK);
  endtask

  // Reset with a list job in flight, a parked wake pending and a resend
  // pending. Afterwards nothing is offered, the old lines miss, and the same
  // trackers and lines work again.
  task automatic test_reset_mid();
    int h = trk_of(KIND_ITRK, 8);
    int w = trk_of(KIND_OTRK, 8);
    int v = trk_of(KIND_SNP_OUT, 2);
    int rs = trk_of(KIND_OTRK, 11);

    set_ins(h, lines[3], 1'b1);
    tick();
    set_ins(rs, lines[4], 1'b1);
    op_resend = 1'b1;
    tick();
    set_wait(w, h);
    tick();
    set_park(v, lines[5], h);
    tick();
    set_rel(h);
    tick();
    do_reset();

    for (int i = 0; i < 6; i++) begin
      if (wake_snp_vld || wake_req_vld) fail("offer after reset", "none", "an offer");
      set_cmp(lines[3+i%3]);
      tick();
    end
    expect_holder(lines[3], NO_TRK);
    expect_holder(lines[4], NO_TRK);

    set_ins(w, lines[3], 1'b1);
    tick();
    set_wait(h, w);
    tick();
    set_park(v, lines[3], w, 1'b1);
    tick();
    set_rel(w);
    tick();
    expect_holder(lines[3], v);
    drain(10);
    set_rel(v);
    tick();
    take_req_wake(h, 1'b0);
    expect_holder(lines[3], h);
  endtask

  // Take every snoop offer for the given cycles while the queues have no
  // room. The inbound request must never be offered, and the given number
  // of snoops must be taken.
  task automatic take_snoops_without_room(int v, int count);
    int n = 0;
    for (int i = 0; i < 12; i++) begin
      if (wake_snp_vld && int'(wake_snp_trk) == v) begin
        fail("parked offer without room", "a snoop", $sformatf("inbound request %0d", v));
      end
      wake_snp_pop = wake_snp_vld && int'(wake_snp_trk) != v;
      n += int'(wake_snp_pop);
      tick();
    end
    if (n != count) fail("snoops taken without room", $sformatf("%0d", count), $sformatf("%0d", n));
    if (!pend_snp[v]) fail($sformatf("inbound request %0d wake", v), "pending", "taken");
    if (wake_snp_vld) fail("parked offer", "none", $sformatf("tracker %0d", wake_snp_trk));
  endtask

  // Once room returns the inbound request is offered within the slack of
  // the idle check and taken
  task automatic take_in_with_room(int v);
    int n = 0;
    oq_room = 1'b1;
    while (!wake_snp_vld && n < SNP_WAKE_SLACK + 2) begin
      tick();
      n++;
    end
    if (!wake_snp_vld || int'(wake_snp_trk) != v) begin
      fail("parked offer after room returns", $sformatf("tracker %0d", v), wake_snp_vld ? $sformatf(
           "tracker %0d", wake_snp_trk) : "none");
    end
    wake_snp_pop = wake_snp_vld;
    tick();
    if (pend_snp[v]) fail($sformatf("inbound request %0d wake", v), "taken", "pending");
  endtask

  // An inbound request and snoops parked on one owner are woken together
  // while the request queues have no room. The snoops are offered and
  // taken, and the request follows once room returns, both when the room
  // goes with the request already on offer and when it is gone at the wake.
  task automatic test_wake_room();
    int h = trk_of(KIND_ITRK, 12);
    int v                         [2];
    int s                         [2] [2];
    v[0]    = trk_of(KIND_ITRK, 0);
    v[1]    = trk_of(KIND_ITRK, 1);
    s[0][0] = trk_of(KIND_SNP_OUT, 0);
    s[0][1] = trk_of(KIND_SNP_IN, 0);
    s[1][0] = trk_of(KIND_SNP_OUT, 1);
    s[1][1] = trk_of(KIND_SNP_IN, N_SNP_IN - 1);

    set_ins(h, lines[0], 1'b1);
    tick();

    // Room goes while the request is on offer
    set_park(v[0], lines[1], h);
    tick();
    for (int i = 0; i < 2; i++) begin
      set_park(s[0][i], lines[1], h);
      tick();
    end
    op_vld  = 1'b1;
    op_trk  = rw_trk_t'(h);
    op_addr = lines[0];
    op_wkp  = 1'b1;
    tick();
    tick();
    if (!wake_snp_vld || int'(wake_snp_trk) != v[0]) begin
      fail("parked offer with room", $sformatf("tracker %0d", v[0]), wake_snp_vld ? $sformatf(
           "tracker %0d", wake_snp_trk) : "none");
    end
    // The room flag is registered, so the offer is given up one cycle after
    // the room goes
    oq_room = 1'b0;
    repeat (2) tick();
    take_snoops_without_room(v[0], 2);
    take_in_with_room(v[0]);

    // Room is gone before the wake, which here is the release of the owner
    oq_room = 1'b0;
    set_park(s[1][0], lines[2], h);
    tick();
    set_park(v[1], lines[2], h);
    tick();
    set_park(s[1][1], lines[2], h);
    tick();
    set_rel(h);
    tick();
    take_snoops_without_room(v[1], 2);
    take_in_with_room(v[1]);
    expect_holder(lines[0], NO_TRK);
  endtask

  task automatic expect_lock(int t, bit held);
    if (lock_hold[t] !== held) begin
      fail($sformatf("o_lock_hold[%0d]", t), $sformatf("%b", held), $sformatf("%b", lock_hold[t]));
    end
  endtask

  // A snoop claims the lock of a waiter whose handoff is pending. The
  // waiter loses its handoff and its offer, and gets the lock back, ahead
  // of the waiter behind it, when the snoop releases. A claim in the cycle
  // that select takes the handoff leaves the waiter without the lock too.
  task automatic test_claim();
    int h = trk_of(KIND_ITRK, 3);
    int s = trk_of(KIND_SNP_IN, 1);
    int t = trk_of(KIND_SNP_OUT, 2);
    int w                         [3];
    w[0] = trk_of(KIND_OTRK, 4);
    w[1] = trk_of(KIND_ITRK, 6);
    w[2] = trk_of(KIND_OTRK, 9);

    set_ins(h, lines[3], 1'b1);
    tick();
    for (int i = 0; i < 2; i++) begin
      set_wait(w[i], h);
      tick();
    end
    set_rel(h);
    tick();
    wait_handoff();
    if (!wake_req_vld || int'(wake_req_trk) != w[0]) begin
      fail("handoff offer", $sformatf("tracker %0d", w[0]), wake_req_vld ? $sformatf(
           "tracker %0d", wake_req_trk) : "none");
    end
    expect_lock(w[0], 1'b1);

    // Claim while the handoff is on offer
    set_claim(s, w[0]);
    tick();
    expect_lock(w[0], 1'b0);
    expect_lock(s, 1'b1);
    repeat (REQ_WAKE_SLACK) begin
      if (wake_req_vld) begin
        fail("request offer after a claim", "none", $sformatf("tracker %0d", wake_req_trk));
      end
      tick();
    end
    expect_holder(lines[3], s);
    set_wait(w[2], s);
    tick();
    wait_list_idle();

    // The lock comes back to the claimed waiter before the ones behind it
    set_rel(s);
    tick();
    take_req_wake(w[0], 1'b0);
    expect_holder(lines[3], w[0]);
    expect_lock(w[0], 1'b1);
    set_rel(w[0]);
    tick();

    // Claim in the cycle select takes the handoff
    while (!wake_req_vld) tick();
    if (int'(wake_req_trk) != w[1]) begin
      fail("handoff offer", $sformatf("tracker %0d", w[1]), $sformatf("tracker %0d", wake_req_trk));
    end
    set_claim(t, w[1]);
    wake_req_pop = 1'b1;
    tick();
    expect_lock(w[1], 1'b0);
    expect_lock(t, 1'b1);
    expect_holder(lines[3], t);
    wait_list_idle();
    set_rel(t);
    tick();
    for (int i = 1; i < 3; i++) begin
      take_req_wake(w[i], 1'b0);
      expect_holder(lines[3], w[i]);
      set_rel(w[i]);
      tick();
    end
    expect_holder(lines[3], NO_TRK);
  endtask

  // ---------------------------------------------------------------------------
  // Random operations
  // ---------------------------------------------------------------------------

  function automatic int pick_trk(bit want_free, bit [3:0] kind_mask);
    int start = $urandom_range(N_TRK - 1);
    for (int i = 0; i < N_TRK; i++) begin
      int t = (start + i) % N_TRK;
      int k = int'(trk_kind(rw_trk_t'(t)));
      if (!kind_mask[k]) continue;
      if (pending(t) || parked_on[t] != NO_TRK || queued(t)) continue;
      if (want_free && !act[t] && cycle - rel_edge[t] > longint'(REUSE_EDGES)) return t;
      if (!want_free && act[t]) return t;
    end
    return NO_TRK;
  endfunction

  // One random operation on the commit port and maybe a fast release, on
  // different trackers and lines as the engine interlock guarantees
  task automatic random_cycle();
    int       choice = $urandom_range(99);
    int       t;
    int       h;
    int       l = $urandom_range(N_LINES - 1);
    rw_addr_t a = lines[l];

    h = holder_of(a);

    if (choice < 30) begin
      t = pick_trk(1'b1, 4'b1111);
      if (t != NO_TRK) begin
        if (h == NO_TRK) begin
          set_ins(t, a, 1'b1);
          op_resend = ($urandom_range(9) == 0);
        end else if (can_wait(t) && $urandom_range(1) == 0) begin
          set_wait(t, h);
        end else if (can_park(t) && (is_snp_kind(t) || trk_kind(rw_trk_t'(h)) == KIND_ITRK)) begin
          bit for_line = is_snp_kind(t);
          set_park(t, a, h, for_line, for_line && woke(h) && $urandom_range(3) != 0);
        end else begin
          set_ins(t, a, 1'b0);
        end
      end
    end else if (choice < 38) begin
      // Park on an owner of another line, as for a victim
      t = pick_trk(1'b1, 4'b1110);
      h = pick_trk(1'b0, 4'b0010);
      if (t != NO_TRK && h != NO_TRK && hold[h] && line[h] != a) set_park(t, a, h);
    end else if (choice < 42) begin
      // A woken snoop that finds its line free takes the lock
      t = pick_trk(1'b0, 4'b1100);
      if (t != NO_TRK && !hold[t] && holder_of(line[t]) == NO_TRK) set_ins(t, line[t], 1'b1);
    end else if (choice < 65) begin
      t = pick_trk(1'b0, 4'b1111);
      if (t != NO_TRK) set_rel(t);
    end else if (choice < 72) begin
      t = pick_trk(1'b0, 4'b1111);
      if (t != NO_TRK) begin
        op_vld  = 1'b1;
        op_trk  = rw_trk_t'(t);
        op_addr = line[t];
        op_wkp  = 1'b1;
      end
    end else if (choice < 76) begin
      t = pick_trk(1'b0, 4'b1111);
      if (t != NO_TRK) begin
        op_vld    = 1'b1;
        op_trk    = rw_trk_t'(t);
        op_addr   = line[t];
        op_resend = 1'b1;
      end
    end else if (choice < 80) begin
      // An outbound tracker moved to another state by its own row
      t = pick_trk(1'b0, 4'b0001);
      if (t != NO_TRK) begin
        op_vld   = 1'b1;
        op_trk   = rw_trk_t'(t);
        op_addr  = line[t];
        op_moved = 1'b1;
      end
    end else if (choice < 84) begin
      // A new snoop claims the lock of a waiter whose handoff is pending
      t = pick_trk(1'b1, 4'b1100);
      if (t != NO_TRK && h != NO_TRK && can_wait(h) && pend_req[h] && !pend_rsd[h] &&
          !pend_snp[h]) begin
        set_claim(t, h);
      end
    end

    // Nothing is keyed on a line whose lock is on its way to a waiter
    if (op_vld && (in_handoff(op_addr, cycle) || in_handoff(op_addr, cycle + 1))) begin
      idle_inputs();
    end

    // Fast release of a holder on another line, not the target of the op
    if ($urandom_range(3) == 0 && !list_busy) begin
      int f = pick_trk(1'b0, 4'b1111);
      if (f != NO_TRK && hold[f] && !in_handoff(
              line[f], cycle
          ) && !(op_vld && (int'(op_trk) == f || line[f] == op_addr ||
                            ((op_wait || op_park || op_claim) && int'(op_on_trk) == f)))) begin
        frel_vld = 1'b1;
        frel_trk = rw_trk_t'(f);
      end
    end

    // Compare a line that this cycle leaves alone
    l = $urandom_range(N_LINES - 1);
    if (!(op_vld && lines[l] == op_addr) && !(frel_vld && lines[l] == line[int'(frel_trk)])) begin
      set_cmp(lines[l]);
    end
    // Select takes a woken inbound request only with room in every queue
    if ($urandom_range(15) == 0) oq_room = !oq_room;
    wake_snp_pop = wake_snp_vld && ($urandom_range(3) != 0) &&
        (oq_room || !is_in_kind(int'(wake_snp_trk)));
    wake_req_pop = wake_req_vld && ($urandom_range(3) != 0);
    tick();
  endtask

  task automatic test_random();
    claims = 0;
    for (int i = 0; i < RANDOM_CYCLES && errors == 0; i++) begin
      random_cycle();
    end
    drain(DRAIN_CYCLES);
    if (claims == 0) fail("lock claims in the run", "at least one", "none");
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors   = 0;
    cycle    = 0;

    // Lines differ in a high bit, a low bit or only the tag
    lines[0] = 40'h00_0000_0040;
    lines[1] = 40'h80_0000_0040;
    lines[2] = 40'h00_0000_0041;
    lines[3] = 40'h12_3456_7890;
    lines[4] = 40'h12_3456_7891;
    lines[5] = 40'hff_ffff_ffff;
    lines[6] = 40'h00_0000_0000;
    lines[7] = 40'h7f_ffff_fffe;

    oq_room  = 1'b1;
    model_reset();
    do_reset();

    case (test_name)
      "cam_hit":        test_cam_hit();
      "cam_same_cycle": test_cam_same_cycle();
      "lock_handoff":   test_lock_handoff();
      "parked_first":   test_parked_first();
      "park_run":       test_park_run();
      "frel_port":      test_frel_port();
      "woke_offer":     test_woke_offer();
      "resend":         test_resend();
      "resend_moved":   test_resend_moved();
      "wake_parked":    test_wake_parked();
      "wake_pops":      test_wake_pops();
      "reset":          test_reset();
      "rel_pick":       test_rel_pick();
      "rel_new_waiter": test_rel_new_waiter();
      "full_queues":    test_full_queues();
      "reset_mid":      test_reset_mid();
      "wake_room":      test_wake_room();
      "claim":          test_claim();
      "random":         test_random();
      default:          fail("test name", "a known test", test_name);
    endcase
    drain(DRAIN_CYCLES);

    if (errors == 0) begin
      $display("PASS %s seed=%0d cycles=%0d", test_name, seed, cycle);
    end else begin
      $display("FAIL %s seed=%0d errors=%0d", test_name, seed, errors);
    end
    $finish;
  end

  // A hung design must not hang the run
  initial begin
    #50_000_000;
    $display("FAIL %s seed=%0d time-out", test_name, seed);
    $finish;
  end

endmodule
