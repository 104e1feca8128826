// =============================================================================
// rw_cfl.sv
// Address CAM, line lock, retry lists and parking
// =============================================================================

module rw_cfl
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_cfl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Compare in select, result in lookup
  input  logic     i_cmp_vld,
  input  rw_addr_t i_cmp_addr,
  output logic     o_cmp_hit,
  output rw_trk_t  o_cmp_holder,
  output logic     o_cmp_woke,
  output logic     o_cmp_stale,
  output logic     o_cmp_handoff,

  // Commit operation on one subject tracker
  input logic     i_op_vld,
  input rw_trk_t  i_op_trk,
  input rw_addr_t i_op_addr,
  input logic     i_op_ins,
  input logic     i_op_ins_holder,
  input logic     i_op_wait,
  input logic     i_op_park,
  input logic     i_op_park_line,
  input logic     i_op_park_run,
  input rw_trk_t  i_op_on_trk,
  input logic     i_op_rel,
  input logic     i_op_wkp,
  input logic     i_op_resend,
  input logic     i_op_moved,
  input logic     i_op_claim,

  // Fast release
  input  logic    i_frel_vld,
  input  rw_trk_t i_frel_trk,
  output logic    o_list_busy,

  // Wake events
  output logic    o_wake_snp_vld,
  output rw_trk_t o_wake_snp_trk,
  input  logic    i_wake_snp_pop,
  output logic    o_wake_req_vld,
  output rw_trk_t o_wake_req_trk,
  output logic    o_wake_req_resend,
  output logic    o_wake_req_moved,
  input  logic    i_wake_req_pop,

  // No output queue is almost full
  input  logic    i_oq_room,

  // Lock holders, for the lock handoffs that select has taken
  output logic [N_TRK-1:0] o_lock_hold
);

  // ---------------------------------------------------------------------------
  // Entry classes
  // ---------------------------------------------------------------------------

  localparam int N = N_TRK;

  // Only request trackers wait. Inbound requests and snoop entries park.
  localparam int WAIT_END = SNP_OUT_BASE;
  localparam int PARK_FIRST = ITRK_BASE;
  localparam int N_PARK = N - PARK_FIRST;

  // Snoop entries keep a full park target, inbound requests park only on an
  // inbound request tracker, the owner of a pending way
  localparam int SNP_FIRST = SNP_OUT_BASE;
  localparam int N_SNP = N - SNP_FIRST;
  localparam int N_IN = N_ITRK;
  localparam int IN_W = $clog2(N_IN);
  localparam int OUT_W = $clog2(N_OTRK);

  typedef logic [IN_W-1:0] in_idx_t;

  function automatic logic [N-1:0] hot(logic vld, rw_trk_t trk);
    hot = '0;
    if (vld) begin
      hot[trk] = 1'b1;
    end
  endfunction

  function automatic logic is_in(rw_trk_t trk);
    is_in = (int'(trk) >= ITRK_BASE) && (int'(trk) < SNP_OUT_BASE);
  endfunction

  function automatic in_idx_t in_idx(rw_trk_t trk);
    in_idx = in_idx_t'(trk - rw_trk_t'(ITRK_BASE));
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // CAM and lock. A released holder whose lock goes to a waiter keeps its
  // hold bit until the handoff is done and is marked as handing meanwhile.
  rw_addr_t [     N-1:0] cam_addr;
  logic     [     N-1:0] hold_r;
  logic     [     N-1:0] hold_nxt;
  logic     [     N-1:0] hand_r;
  logic     [     N-1:0] hand_nxt;
  logic     [     N-1:0] queued_r;
  logic     [     N-1:0] queued_nxt;

  // Park records
  logic     [ N_SNP-1:0] spark_r;
  logic     [ N_SNP-1:0] spark_nxt;
  rw_trk_t  [ N_SNP-1:0] spark_on;
  logic     [ N_SNP-1:0] spark_line;
  logic     [ N_SNP-1:0] spark_run;
  logic     [  N_IN-1:0] ipark_r;
  logic     [  N_IN-1:0] ipark_nxt;
  in_idx_t  [  N_IN-1:0] ipark_on;

  // Pending wakes
  logic     [N_PARK-1:0] pend_snp_r;
  logic     [N_PARK-1:0] pend_snp_nxt;
  logic     [     N-1:0] pend_req_r;
  logic     [     N-1:0] pend_req_nxt;
  logic     [     N-1:0] resend_r;
  logic     [     N-1:0] resend_nxt;

  // Outbound resends whose tracker has since changed its own state
  logic     [N_OTRK-1:0] moved_r;
  logic     [N_OTRK-1:0] moved_nxt;

  // Offers and the takes of the previous cycle
  logic                  snp_vld_r;
  logic                  snp_vld_nxt;
  rw_trk_t               snp_trk_r;
  rw_trk_t               snp_trk_nxt;
  logic                  req_vld_r;
  logic                  req_vld_nxt;
  rw_trk_t               req_trk_r;
  rw_trk_t               req_trk_nxt;
  logic                  req_resend_r;
  logic                  req_resend_nxt;
  logic                  take_snp_r;
  rw_trk_t               take_snp_trk_r;
  logic                  take_req_r;
  rw_trk_t               take_req_trk_r;
  logic                  room_r;

  // ---------------------------------------------------------------------------
  // Wake state per entry
  // ---------------------------------------------------------------------------

  logic     [     N-1:0] snp_off_hot;
  logic     [     N-1:0] req_off_hot;
  logic     [     N-1:0] pend_snp_all;
  logic     [     N-1:0] woke;
  logic     [     N-1:0] handoff;

  assign snp_off_hot  = hot(snp_vld_r, snp_trk_r);
  assign req_off_hot  = hot(req_vld_r, req_trk_r);
  assign pend_snp_all = {pend_snp_r, PARK_FIRST'(0)};

  // A lock handoff or parked wake that select has not taken. An offered
  // entry keeps its resend mark, so the mark also covers the offer.
  assign woke         = pend_snp_all | snp_off_hot | ((pend_req_r | req_off_hot) & ~resend_r);

  // The part of it that is a lock handoff, which a snoop can claim
  assign handoff      = (pend_req_r | req_off_hot) & ~resend_r;

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------

  // The holder encode is split over the edge. Select registers a hit and a
  // local index for every group of GROUP entries, and lookup finishes the
  // encode from those flops, so the compare address only passes the compare
  // and the first levels of the OR tree.
  localparam int GROUP = 16;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int N_GROUP = (N + GROUP - 1) / GROUP;
  localparam int GROUP_IDX_W = $clog2(N_GROUP);

  typedef logic [GROUP_W-1:0] local_t;

  logic   [      N-1:0] cmp_match;
  logic   [N_GROUP-1:0] grp_hit;
  logic   [N_GROUP-1:0] grp_woke;
  logic   [N_GROUP-1:0] grp_stale;
  logic   [N_GROUP-1:0] grp_hand;
  local_t [N_GROUP-1:0] grp_idx;

  always_comb begin
    cmp_match = '0;
    for (int i = 0; i < N; i++) begin
      cmp_match[i] = hold_r[i] & (cam_addr[i] == i_cmp_addr);
    end
    for (int g = 0; g < N_GROUP; g++) begin
      grp_hit[g]   = 1'b0;
      grp_woke[g]  = 1'b0;
      grp_stale[g] = 1'b0;
      grp_hand[g]  = 1'b0;
      grp_idx[g]   = '0;
      for (int j = 0; j < GROUP; j++) begin
        if (g * GROUP + j < N) begin
          grp_hit[g] |= cmp_match[g*GROUP+j];
          grp_woke[g] |= cmp_match[g*GROUP+j] & woke[g*GROUP+j];
          grp_stale[g] |= cmp_match[g*GROUP+j] & hand_r[g*GROUP+j];
          grp_hand[g] |= cmp_match[g*GROUP+j] & handoff[g*GROUP+j];
          grp_idx[g] |= cmp_match[g*GROUP+j] ? local_t'(j) : '0;
        end
      end
    end
  end

  logic                 cmp_vld_r;
  logic   [N_GROUP-1:0] grp_hit_r;
  logic   [N_GROUP-1:0] grp_woke_r;
  logic   [N_GROUP-1:0] grp_stale_r;
  logic   [N_GROUP-1:0] grp_hand_r;
  local_t [N_GROUP-1:0] grp_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_vld_r   <= 1'b0;
      grp_hit_r   <= '0;
      grp_woke_r  <= '0;
      grp_stale_r <= '0;
      grp_hand_r  <= '0;
      grp_idx_r   <= '0;
    end else begin
      cmp_vld_r <= i_cmp_vld;
      if (i_cmp_vld) begin
        grp_hit_r   <= grp_hit;
        grp_woke_r  <= grp_woke;
        grp_stale_r <= grp_stale;
        grp_hand_r  <= grp_hand;
        grp_idx_r   <= grp_idx;
      end
    end
  end

  // Finish the encode
  logic                     hit_any;
  logic   [GROUP_IDX_W-1:0] hit_group;
  local_t                   hit_local;

  always_comb begin
    hit_any   = 1'b0;
    hit_group = '0;
    hit_local = '0;
    for (int g = 0; g < N_GROUP; g++) begin
      hit_any |= grp_hit_r[g];
      hit_group |= grp_hit_r[g] ? GROUP_IDX_W'(g) : '0;
      hit_local |= grp_hit_r[g] ? grp_idx_r[g] : '0;
    end
  end

  assign o_cmp_hit    = cmp_vld_r & hit_any;
  assign o_cmp_holder = rw_trk_t'({hit_group, hit_local});
  assign o_cmp_woke   = cmp_vld_r & (|grp_woke_r);
  assign o_cmp_stale  = cmp_vld_r & (|grp_stale_r);
  assign o_cmp_handoff = cmp_vld_r & (|grp_hand_r);

  // ---------------------------------------------------------------------------
  // Operation decode
  // ---------------------------------------------------------------------------

  logic op_ins;
  logic op_holder;
  logic op_wait;
  logic op_park;
  logic op_rel;
  logic op_wake;
  logic op_resend;
  logic op_moved;
  logic op_claim;

  // A waiter is entered as a non-holder so that it already has the line
  // address when the lock reaches it
  assign op_ins    = i_op_vld & (i_op_ins | i_op_wait);
  assign op_holder = i_op_ins & i_op_ins_holder & ~i_op_wait;
  assign op_wait   = i_op_vld & i_op_wait;
  assign op_park   = i_op_vld & i_op_park;
  assign op_rel    = i_op_vld & i_op_rel;
  assign op_wake   = i_op_vld & (i_op_rel | i_op_wkp);
  assign op_resend = i_op_vld & i_op_resend;
  assign op_moved  = i_op_vld & i_op_moved;
  assign op_claim  = i_op_vld & i_op_claim;

  logic op_holds;
  logic op_queued;
  logic on_queued;
  logic fr_holds;
  logic fr_queued;

  assign op_holds  = hold_r[i_op_trk];
  assign op_queued = queued_r[i_op_trk];
  assign on_queued = queued_r[i_op_on_trk];
  assign fr_holds  = hold_r[i_frel_trk];
  assign fr_queued = queued_r[i_frel_trk];

  // A run park on a target whose wake is already taken wakes at once, as
  // the target's woken event has passed select and the interlock orders it
  logic run_now;

  assign run_now = op_park & i_op_park_run & ~woke[i_op_on_trk];

  logic [N-1:0] ins_hot;
  logic [N-1:0] rel_hot;
  logic [N-1:0] park_hot;
  logic [N-1:0] now_hot;
  logic [N-1:0] resend_hot;
  logic [N-1:0] moved_hot;
  logic [N-1:0] on_hot;
  logic [N-1:0] record_hot;
  logic [N-1:0] claimer_hot;
  logic [N-1:0] claimed_hot;

  assign ins_hot    = hot(op_ins, i_op_trk);
  assign rel_hot    = hot(op_rel, i_op_trk) | hot(i_frel_vld, i_frel_trk);
  assign park_hot   = hot(op_park & ~run_now, i_op_trk);
  assign now_hot    = hot(run_now, i_op_trk);
  assign resend_hot = hot(op_resend, i_op_trk);
  assign moved_hot  = hot(op_moved, i_op_trk);
  assign on_hot     = hot(op_wait, i_op_on_trk);

  // A snoop that claims the lock of a waiter handed it but not yet run is
  // entered as holder, and the waiter goes back to waiting behind it
  assign claimer_hot = hot(op_claim, i_op_trk);
  assign claimed_hot = hot(op_claim, i_op_on_trk);

  // A park record is written also for a run park that wakes at once, which
  // leaves the woken check off the gate enable. Its flag is not set.
  assign record_hot = hot(op_park, i_op_trk);

  // ---------------------------------------------------------------------------
  // Snoop parks and lock pass to a parked snoop
  // ---------------------------------------------------------------------------

  // A snoop parked on the released holder for its line takes the lock and
  // the retry list, lowest ID first. Any other snoop parked there is woken
  // and finds the new holder.
  logic [N_SNP-1:0] snp_op_on;
  logic [N_SNP-1:0] snp_fr_on;
  logic [N_SNP-1:0] snp_run_end;
  logic [N_SNP-1:0] snp_unpark;
  logic [N_SNP-1:0] op_snp_cand;
  logic [N_SNP-1:0] fr_snp_cand;

  always_comb begin
    for (int s = 0; s < N_SNP; s++) begin
      snp_op_on[s] = spark_r[s] & ~rel_hot[SNP_FIRST+s] & (spark_on[s] == i_op_trk);
      snp_fr_on[s] = spark_r[s] & ~rel_hot[SNP_FIRST+s] & (spark_on[s] == i_frel_trk);
      snp_run_end[s] = spark_r[s] & ~rel_hot[SNP_FIRST+s] & spark_run[s] &
                       ((take_snp_r & (spark_on[s] == take_snp_trk_r)) |
                        (take_req_r & (spark_on[s] == take_req_trk_r)));
      snp_unpark[s] = (op_wake & snp_op_on[s]) | (i_frel_vld & snp_fr_on[s]) | snp_run_end[s];
      op_snp_cand[s] = snp_op_on[s] & spark_line[s];
      fr_snp_cand[s] = snp_fr_on[s] & spark_line[s];
    end
  end

  localparam int SNP_IDX_W = $clog2(N_SNP);

  logic                    op_snp_vld;
  logic                    fr_snp_vld;
  logic    [SNP_IDX_W-1:0] op_snp_idx;
  logic    [SNP_IDX_W-1:0] fr_snp_idx;
  logic                    op_snp_pass;
  logic                    fr_snp_pass;
  rw_trk_t                 op_snp_trk;
  rw_trk_t                 fr_snp_trk;
  logic    [        N-1:0] op_snp_hot;
  logic    [        N-1:0] fr_snp_hot;
  logic    [        N-1:0] snp_pass_hot;

  rw_prio_enc #(
    .W(N_SNP)
  ) u_op_snp (
    .i_vec(op_snp_cand),
    .o_vld(op_snp_vld),
    .o_idx(op_snp_idx)
  );

  rw_prio_enc #(
    .W(N_SNP)
  ) u_fr_snp (
    .i_vec(fr_snp_cand),
    .o_vld(fr_snp_vld),
    .o_idx(fr_snp_idx)
  );

  assign op_snp_trk   = rw_trk_t'(op_snp_idx) + rw_trk_t'(SNP_FIRST);
  assign fr_snp_trk   = rw_trk_t'(fr_snp_idx) + rw_trk_t'(SNP_FIRST);
  assign op_snp_pass  = op_rel & op_holds & op_snp_vld;
  assign fr_snp_pass  = i_frel_vld & fr_holds & fr_snp_vld;
  assign op_snp_hot   = hot(op_snp_pass, op_snp_trk);
  assign fr_snp_hot   = hot(fr_snp_pass, fr_snp_trk);
  assign snp_pass_hot = op_snp_hot | fr_snp_hot;

  // ---------------------------------------------------------------------------
  // Victim parks of inbound requests
  // ---------------------------------------------------------------------------

  logic               op_in;
  logic               fr_in;
  in_idx_t            op_in_idx;
  in_idx_t            fr_in_idx;
  logic    [N_IN-1:0] in_unpark;

  assign op_in     = op_wake & is_in(i_op_trk);
  assign fr_in     = i_frel_vld & is_in(i_frel_trk);
  assign op_in_idx = in_idx(i_op_trk);
  assign fr_in_idx = in_idx(i_frel_trk);

  always_comb begin
    for (int j = 0; j < N_IN; j++) begin
      in_unpark[j] = ipark_r[j] & ~rel_hot[ITRK_BASE+j] &
                     ((op_in & (ipark_on[j] == op_in_idx)) |
                      (fr_in & (ipark_on[j] == fr_in_idx)));
    end
  end

  logic [N-1:0] unpark;

  assign unpark = {snp_unpark, SNP_FIRST'(0)} | (N'(in_unpark) << ITRK_BASE);

  // ---------------------------------------------------------------------------
  // List jobs
  // ---------------------------------------------------------------------------

  // A release of a holder with waiters and a wait are list jobs. A release
  // whose lock goes to a waiter leaves the holder in the CAM, marked as
  // handing, until the job has read the list.
  logic    op_job;
  logic    fr_job;
  rw_job_t op_job_ent;
  rw_job_t fr_job_ent;
  logic    op_defer;
  logic    fr_defer;

  assign op_job   = op_wait | op_claim | (op_rel & op_holds & op_queued);
  assign fr_job   = i_frel_vld & fr_holds & fr_queued;
  assign op_defer = op_rel & op_holds & op_queued & ~op_snp_pass;
  assign fr_defer = fr_job & ~fr_snp_pass;

  always_comb begin
    op_job_ent = '{kind: JOB_WAIT, head: i_op_on_trk, other: i_op_trk, queued: on_queued};
    if (op_claim) begin
      op_job_ent.kind = JOB_CLAIM;
    end else if (!op_wait) begin
      op_job_ent = '{
          kind: op_snp_pass ? JOB_COPY : JOB_PASS,
          head: i_op_trk,
          other: op_snp_trk,
          queued: 1'b1
      };
    end
    fr_job_ent = '{
        kind: fr_snp_pass ? JOB_COPY : JOB_PASS,
        head: i_frel_trk,
        other: fr_snp_trk,
        queued: 1'b1
    };
  end

  // Retry lists
  logic    pass_vld;
  rw_trk_t pass_trk;
  rw_trk_t pass_head;
  logic    pass_more;

  rw_cfl_list u_list (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_op_vld   (op_job),
    .i_op_job   (op_job_ent),
    .i_frel_vld (fr_job),
    .i_frel_job (fr_job_ent),
    .o_busy     (o_list_busy),
    .o_pass_vld (pass_vld),
    .o_pass_trk (pass_trk),
    .o_pass_head(pass_head),
    .o_pass_more(pass_more)
  );

  logic [N-1:0] pass_hot;
  logic [N-1:0] handed_hot;

  assign pass_hot   = hot(pass_vld, pass_trk);
  assign handed_hot = hot(pass_vld, pass_head);

  // ---------------------------------------------------------------------------
  // Wake offers
  // ---------------------------------------------------------------------------

  logic snp_drop;
  logic snp_load;
  localparam int PARK_IDX_W = $clog2(N_PARK);

  logic                     snp_cand_vld;
  logic    [    N_PARK-1:0] snp_cand_vec;
  logic    [PARK_IDX_W-1:0] snp_cand_idx;
  logic                     req_drop;
  logic                     req_load;
  logic                     req_cand_vld;
  rw_trk_t                  req_cand_trk;

  // A woken inbound request replays its request and is admitted only with
  // room in every output queue. While the registered room flag is low the
  // picker passes over inbound requests, and one on offer is given back to
  // its pending bit, so that it does not hold back the snoops behind it.
  logic    [    N_PARK-1:0] in_skip;
  logic                     snp_yield;

  assign in_skip      = room_r ? '0 : N_PARK'({N_IN{1'b1}});
  assign snp_yield    = snp_vld_r & is_in(snp_trk_r) & ~room_r & ~i_wake_snp_pop & ~snp_drop;

  // The picker skips the entry on offer, whose pending bit is cleared one
  // cycle after it is loaded
  assign snp_cand_vec = pend_snp_r & ~snp_off_hot[N-1:PARK_FIRST] & ~in_skip;

  rw_prio_enc #(
    .W(N_PARK)
  ) u_snp_pick (
    .i_vec(snp_cand_vec),
    .o_vld(snp_cand_vld),
    .o_idx(snp_cand_idx)
  );

  rw_prio_enc #(
    .W(N)
  ) u_req_pick (
    .i_vec(pend_req_r & ~req_off_hot),
    .o_vld(req_cand_vld),
    .o_idx(req_cand_trk)
  );

  // A released tracker loses its pending wake and its offer, so a later
  // owner of the ID is never woken by mistake. The offers and the picks are
  // matched against the two release indices rather than read from the
  // release decode, which keeps the decode off the picker's path.
  function automatic logic released(rw_trk_t trk);
    released = (op_rel && (trk == i_op_trk)) || (i_frel_vld && (trk == i_frel_trk));
  endfunction

  // A lock handoff withdrawn by a snoop's claim leaves the request port the
  // same way
  function automatic logic withdrawn(rw_trk_t trk);
    withdrawn = released(trk) || (op_claim && (trk == i_op_on_trk));
  endfunction

  rw_trk_t snp_cand_trk;
  logic    snp_cand_rel;
  logic    req_cand_rel;

  assign snp_cand_trk = rw_trk_t'(snp_cand_idx) + rw_trk_t'(PARK_FIRST);
  assign snp_cand_rel = released(snp_cand_trk);
  assign req_cand_rel = withdrawn(req_cand_trk);

  // Only the offer registers see the takes of this cycle
  assign snp_drop     = snp_vld_r & released(snp_trk_r);
  assign snp_load     = ~snp_vld_r | i_wake_snp_pop | snp_drop | snp_yield;
  assign req_drop     = req_vld_r & withdrawn(req_trk_r);
  assign req_load     = ~req_vld_r | i_wake_req_pop | req_drop;

  always_comb begin
    snp_vld_nxt    = snp_vld_r;
    snp_trk_nxt    = snp_trk_r;
    req_vld_nxt    = req_vld_r;
    req_trk_nxt    = req_trk_r;
    req_resend_nxt = req_resend_r;
    if (snp_load) begin
      snp_vld_nxt = snp_cand_vld & ~snp_cand_rel;
      snp_trk_nxt = snp_cand_trk;
    end
    if (req_load) begin
      req_vld_nxt    = req_cand_vld & ~req_cand_rel;
      req_trk_nxt    = req_cand_trk;
      req_resend_nxt = resend_r[req_cand_trk];
    end
  end

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------

  logic [N-1:0] rel_now;
  logic [N-1:0] defer_hot;
  logic [N-1:0] yield_hot;

  assign yield_hot = hot(snp_yield, snp_trk_r);

  assign defer_hot = hot(op_defer, i_op_trk) | hot(fr_defer, i_frel_trk);
  assign rel_now   = rel_hot & ~defer_hot;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      if (ins_hot[i]) begin
        hold_nxt[i] = op_holder;
      end else begin
        hold_nxt[i] = (hold_r[i] & ~rel_now[i] & ~handed_hot[i] & ~claimed_hot[i]) |
                      snp_pass_hot[i] | pass_hot[i];
      end
      hand_nxt[i]   = (hand_r[i] & ~handed_hot[i]) | defer_hot[i];

      queued_nxt[i] = queued_r[i];
      if (rel_hot[i]) begin
        queued_nxt[i] = 1'b0;
      end else if (op_snp_hot[i]) begin
        queued_nxt[i] = op_queued;
      end else if (fr_snp_hot[i]) begin
        queued_nxt[i] = fr_queued;
      end else if (pass_hot[i]) begin
        queued_nxt[i] = pass_more;
      end else if (on_hot[i] || claimer_hot[i]) begin
        queued_nxt[i] = 1'b1;
      end else if (claimed_hot[i]) begin
        queued_nxt[i] = 1'b0;
      end

      pend_req_nxt[i] = (pend_req_r[i] & ~rel_hot[i] & ~req_off_hot[i] & ~claimed_hot[i]) |
                        pass_hot[i] | resend_hot[i];
      if (resend_hot[i] || pass_hot[i]) begin
        resend_nxt[i] = resend_hot[i];
      end else begin
        resend_nxt[i] = resend_r[i];
      end
    end

    // Only a resend still pending or on offer is marked. One already taken
    // is marked by lookup, which sees the same commit.
    for (int o = 0; o < N_OTRK; o++) begin
      if (resend_hot[o] || pass_hot[o] || rel_hot[o]) begin
        moved_nxt[o] = 1'b0;
      end else begin
        moved_nxt[o] = moved_r[o] |
                       (moved_hot[o] & resend_r[o] & (pend_req_r[o] | req_off_hot[o]));
      end
    end

    for (int k = 0; k < N_PARK; k++) begin
      pend_snp_nxt[k] = (pend_snp_r[k] & ~rel_hot[PARK_FIRST+k] & ~snp_off_hot[PARK_FIRST+k]) |
                        unpark[PARK_FIRST+k] | now_hot[PARK_FIRST+k] | yield_hot[PARK_FIRST+k];
    end

    for (int s = 0; s < N_SNP; s++) begin
      spark_nxt[s] = (spark_r[s] & ~snp_unpark[s] & ~rel_hot[SNP_FIRST+s]) | park_hot[SNP_FIRST+s];
    end

    for (int j = 0; j < N_IN; j++) begin
      ipark_nxt[j] = (ipark_r[j] & ~in_unpark[j] & ~rel_hot[ITRK_BASE+j]) | park_hot[ITRK_BASE+j];
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  // Every CAM address entry is clocked through its own gate, opened by the
  // insert, because ASAP7 has no flop with an enable and a hold multiplexer
  // on every address bit would cost more than the gate
  for (genvar i = 0; i < N; i++) begin : g_cam
    logic     entry_clk;
    rw_addr_t addr_r;

    rw_cg u_cg (
      .i_clk(i_clk),
      .i_en (ins_hot[i]),
      .o_clk(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      addr_r <= i_op_addr;
    end

    assign cam_addr[i] = addr_r;
  end

  // Park records, one gate per entry, opened by the park of the entry
  for (genvar s = 0; s < N_SNP; s++) begin : g_spark
    logic    entry_clk;
    rw_trk_t on_r;
    logic    line_r;
    logic    run_r;

    rw_cg u_cg (
      .i_clk(i_clk),
      .i_en (record_hot[SNP_FIRST+s]),
      .o_clk(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      on_r   <= i_op_on_trk;
      line_r <= i_op_park_line;
      run_r  <= i_op_park_run;
    end

    assign spark_on[s]   = on_r;
    assign spark_line[s] = line_r;
    assign spark_run[s]  = run_r;
  end

  for (genvar j = 0; j < N_IN; j++) begin : g_ipark
    logic    entry_clk;
    in_idx_t on_r;

    rw_cg u_cg (
      .i_clk(i_clk),
      .i_en (record_hot[ITRK_BASE+j]),
      .o_clk(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      on_r <= in_idx(i_op_on_trk);
    end

    assign ipark_on[j] = on_r;
  end

  // Addresses, park targets and take indices are only read behind a hold,
  // park or take valid bit, so they are not reset
  always_ff @(posedge i_clk) begin
    take_snp_trk_r <= snp_trk_r;
    take_req_trk_r <= req_trk_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r       <= '0;
      hand_r       <= '0;
      queued_r     <= '0;
      spark_r      <= '0;
      ipark_r      <= '0;
      pend_snp_r   <= '0;
      pend_req_r   <= '0;
      resend_r     <= '0;
      moved_r      <= '0;
      snp_vld_r    <= 1'b0;
      snp_trk_r    <= '0;
      req_vld_r    <= 1'b0;
      req_trk_r    <= '0;
      req_resend_r <= 1'b0;
      take_snp_r   <= 1'b0;
      take_req_r   <= 1'b0;
      room_r       <= 1'b1;
    end else begin
      hold_r       <= hold_nxt;
      hand_r       <= hand_nxt;
      queued_r     <= queued_nxt;
      spark_r      <= spark_nxt;
      ipark_r      <= ipark_nxt;
      pend_snp_r   <= pend_snp_nxt;
      pend_req_r   <= pend_req_nxt;
      resend_r     <= resend_nxt;
      moved_r      <= moved_nxt;
      snp_vld_r    <= snp_vld_nxt;
      snp_trk_r    <= snp_trk_nxt;
      req_vld_r    <= req_vld_nxt;
      req_trk_r    <= req_trk_nxt;
      req_resend_r <= req_resend_nxt;
      take_snp_r   <= i_wake_snp_pop;
      take_req_r   <= i_wake_req_pop;
      room_r       <= i_oq_room;
    end
  end

  assign o_wake_snp_vld    = snp_vld_r;
  assign o_wake_snp_trk    = snp_trk_r;
  assign o_wake_req_vld    = req_vld_r;
  assign o_wake_req_trk    = req_trk_r;
  assign o_wake_req_resend = req_resend_r;
  assign o_wake_req_moved  = req_resend_r && (int'(req_trk_r) < N_OTRK) &&
                             moved_r[OUT_W'(req_trk_r)];
  assign o_lock_hold       = hold_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Entered and waiting shadows, kept for the checks only
  logic [N-1:0] vld_r;
  logic [N-1:0] waiting_r;
  logic [N-1:0] ins_clash;
  logic [N-1:0] parked;

  assign parked = {spark_r, SNP_FIRST'(0)} | (N'(ipark_r) << ITRK_BASE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r     <= '0;
      waiting_r <= '0;
    end else begin
      vld_r     <= (vld_r & ~rel_hot) | ins_hot;
      waiting_r <= (waiting_r & ~pass_hot & ~rel_hot) | hot(op_wait, i_op_trk) | claimed_hot;
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      ins_clash[i] = hold_r[i] & ~rel_hot[i] & ~ins_hot[i] & ~claimed_hot[i] &
                     (cam_addr[i] == i_op_addr);
    end
  end

  a_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grp_hit_r & (grp_hit_r - 1'b1)) == '0);

  a_one_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cmp_vld || ($countones(
      cmp_match
  ) <= 1));

  a_ins_holder_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_ins && op_holder) || (ins_clash == '0));

  // A tracker is entered once. A holder may be entered again as holder of
  // the same line, and a woken snoop that finds its line free takes the lock.
  a_ins_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_ins || !vld_r[i_op_trk] ||
    (op_holder && (cam_addr[i_op_trk] == i_op_addr) && !hand_r[i_op_trk] &&
     (hold_r[i_op_trk] || (!park_hot[i_op_trk] && !waiting_r[i_op_trk]))));

  a_target_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_wait || op_park) || (vld_r[i_op_on_trk] && hold_r[i_op_on_trk] && !hand_r[i_op_on_trk]));

  a_target_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_wait || op_park) || (i_op_on_trk != i_op_trk));

  a_wait_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !op_wait || (int'(i_op_trk) < WAIT_END));

  a_park_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_park || (int'(i_op_trk) >= PARK_FIRST));

  // An inbound request parks only on the owner of a pending way
  a_park_in_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(op_park && is_in(
      i_op_trk
  )) || is_in(
      i_op_on_trk
  ));

  a_wait_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_wait || (!waiting_r[i_op_trk] && !hold_r[i_op_trk]));

  a_park_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !op_park || !parked[i_op_trk]);

  a_op_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_rel || !(i_op_ins || i_op_wait || i_op_park || i_op_resend || i_op_moved || i_op_claim));

  // A moved mark names an outbound tracker and never comes with a new resend
  a_moved_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_moved || ((int'(i_op_trk) < N_OTRK) && !i_op_resend));

  // A claim enters a snoop as holder of the line of a request that holds the
  // lock from a handoff and has not run, so it has no parked wake
  a_claim_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_claim |-> op_ins && op_holder && !i_op_park && !i_op_resend && !i_op_wkp &&
                (int'(i_op_trk) >= SNP_FIRST) && (int'(i_op_on_trk) < WAIT_END) &&
                vld_r[i_op_on_trk] && hold_r[i_op_on_trk] && !hand_r[i_op_on_trk] &&
                (cam_addr[i_op_on_trk] == i_op_addr) && !pend_snp_all[i_op_on_trk] &&
                !snp_off_hot[i_op_on_trk] && !resend_r[i_op_on_trk]);

  // The waiter keeps no lock handoff and no offer after a claim
  a_claim_withdrawn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_claim |=> !pend_req_r[$past(i_op_on_trk)] && !hold_r[$past(i_op_on_trk)] &&
                !(req_vld_r && (req_trk_r == $past(i_op_on_trk))) && hold_r[$past(i_op_trk)] &&
                queued_r[$past(i_op_trk)]);

  a_rel_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_rel && i_frel_vld) || (i_op_trk != i_frel_trk));

  a_rel_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_rel || (vld_r[i_op_trk] && !hand_r[i_op_trk]));

  a_frel_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_frel_vld || (vld_r[i_frel_trk] && !hand_r[i_frel_trk]));

  a_rel_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rel_hot & waiting_r) == '0);

  a_frel_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_op_vld && i_frel_vld) ||
    ((i_frel_trk != i_op_trk) &&
     (!(op_wait || op_park) || (i_frel_trk != i_op_on_trk))));

  // A fast release waits for the list jobs ahead of it
  a_frel_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_frel_vld || !o_list_busy);

  // The oldest waiter takes the lock
  a_pass_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pass_vld || (waiting_r[pass_trk] && hold_r[pass_head] && hand_r[pass_head]));

  a_wake_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (((pass_hot | resend_hot) & (pend_req_r | req_off_hot)) == '0) &&
    (((unpark | now_hot) & (pend_snp_all | snp_off_hot)) == '0));

  a_snp_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wake_snp_pop || o_wake_snp_vld);

  a_req_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wake_req_pop || o_wake_req_vld);

  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_wake_snp_vld && !i_wake_snp_pop && !snp_drop && !snp_yield
  ) || (o_wake_snp_vld && (o_wake_snp_trk == $past(
      o_wake_snp_trk
  ))));

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_wake_req_vld && !i_wake_req_pop && !req_drop
  ) || (o_wake_req_vld && (o_wake_req_trk == $past(
      o_wake_req_trk
  )) && (o_wake_req_resend == $past(
      o_wake_req_resend
  ))));

  // An inbound request is offered on the parked port only after a cycle
  // with room, and one given back stays woken
  a_snp_in_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wake_snp_vld && is_in(
      o_wake_snp_trk
  ) |-> $past(
      room_r
  ));

  a_snp_yield_woke :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_yield |=> woke[$past(snp_trk_r)]);

  a_holder_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hold_r & ~vld_r & ~hand_r) == '0);

  a_queued_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queued_r & ~hold_r) == '0);

  a_hand_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hand_r & ~hold_r) == '0);

  a_snoop_pass_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (op_snp_hot & fr_snp_hot) == '0);

  // The lock never reaches an entry that already holds it
  a_pass_new_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pass_hot | snp_pass_hot) & hold_r) == '0);

  // Only snoops park for the line, or until a wake is taken
  a_park_line_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_park && (i_op_park_line || i_op_park_run)) || (int'(i_op_trk) >= SNP_FIRST));

  a_park_run_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_park && i_op_park_run) || i_op_park_line);

  // A gated field changes only after an edge at which its gate was open
  for (genvar i = 0; i < N; i++) begin : g_cam_chk
    a_cam_gated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
        cam_addr[i]
    ) || $past(
        ins_hot[i]
    ));
  end

  for (genvar s = 0; s < N_SNP; s++) begin : g_spark_chk
    a_spark_gated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
        {spark_on[s], spark_line[s], spark_run[s]}
    ) || $past(
        record_hot[SNP_FIRST+s]
    ));
  end

  for (genvar j = 0; j < N_IN; j++) begin : g_ipark_chk
    a_ipark_gated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
        ipark_on[j]
    ) || $past(
        record_hot[ITRK_BASE+j]
    ));
  end
`endif

endmodule
