// =============================================================================
// rw_cfl.sv
// Address CAM, line lock, retry queue and parking
// =============================================================================

module rw_cfl
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Compare in select, result in lookup
  input  logic     i_cmp_vld,
  input  rw_addr_t i_cmp_addr,
  output logic     o_cmp_hit,
  output rw_trk_t  o_cmp_holder,
  output logic     o_cmp_woke,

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

  // Fast release
  input logic    i_frel_vld,
  input rw_trk_t i_frel_trk,

  // Wake events
  output logic    o_wake_snp_vld,
  output rw_trk_t o_wake_snp_trk,
  input  logic    i_wake_snp_pop,
  output logic    o_wake_req_vld,
  output rw_trk_t o_wake_req_trk,
  output logic    o_wake_req_resend,
  input  logic    i_wake_req_pop
);

  // ---------------------------------------------------------------------------
  // Entry classes
  // ---------------------------------------------------------------------------

  localparam int N = N_TRK;

  // Only request trackers wait in a retry queue and only agent-side and
  // snoop trackers park. The parking flops of outbound entries are constant
  // and are removed by synthesis.
  localparam int WAIT_END = SNP_OUT_BASE;
  localparam int PARK_FIRST = ITRK_BASE;

  // Only snoop entries take the lock from the holder they are parked on
  localparam int SNP_FIRST = SNP_OUT_BASE;
  localparam int N_SNP = N - SNP_FIRST;

  function automatic logic [N-1:0] hot(logic vld, rw_trk_t trk);
    hot = '0;
    if (vld) begin
      hot[trk] = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  rw_addr_t [N-1:0] addr_r;
  rw_addr_t [N-1:0] addr_nxt;
  logic     [N-1:0] vld_r;
  logic     [N-1:0] vld_nxt;
  logic     [N-1:0] hold_r;
  logic     [N-1:0] hold_nxt;

  // Retry queue: a holder points at its first waiter (next) and its last
  // (tail), every waiter at the one behind it
  rw_trk_t  [N-1:0] next_r;
  rw_trk_t  [N-1:0] next_nxt;
  rw_trk_t  [N-1:0] tail_r;
  rw_trk_t  [N-1:0] tail_nxt;
  logic     [N-1:0] queued_r;
  logic     [N-1:0] queued_nxt;

  // Parking. A line park is on the holder of the entry's own line, a run
  // park lasts only until the target's pending wake is taken.
  logic     [N-1:0] park_r;
  logic     [N-1:0] park_nxt;
  rw_trk_t  [N-1:0] park_on_r;
  rw_trk_t  [N-1:0] park_on_nxt;
  logic     [N-1:0] park_line_r;
  logic     [N-1:0] park_line_nxt;
  logic     [N-1:0] park_run_r;
  logic     [N-1:0] park_run_nxt;

  // Pending wakes
  logic     [N-1:0] wake_snp_r;
  logic     [N-1:0] wake_snp_nxt;
  logic     [N-1:0] wake_req_r;
  logic     [N-1:0] wake_req_nxt;
  logic     [N-1:0] resend_r;
  logic     [N-1:0] resend_nxt;

  // Lock handoff or parked wake not yet taken by select
  logic     [N-1:0] woke_r;
  logic     [N-1:0] woke_nxt;

  // Offers and compare result
  logic             snp_vld_r;
  logic             snp_vld_nxt;
  rw_trk_t          snp_trk_r;
  rw_trk_t          snp_trk_nxt;
  logic             req_vld_r;
  logic             req_vld_nxt;
  rw_trk_t          req_trk_r;
  rw_trk_t          req_trk_nxt;
  logic             req_resend_r;
  logic             req_resend_nxt;

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------

  // The holder encode is split over the edge. Select registers a hit and a
  // local index for every group of GROUP entries, and lookup finishes the
  // encode from those flops, so the late compare address only passes the
  // compare and the first levels of the OR tree.
  localparam int GROUP = 16;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int N_GROUP = (N + GROUP - 1) / GROUP;
  localparam int GROUP_IDX_W = $clog2(N_GROUP);

  typedef logic [GROUP_W-1:0] local_t;

  logic   [      N-1:0] cmp_match;
  logic   [N_GROUP-1:0] grp_hit;
  logic   [N_GROUP-1:0] grp_woke;
  local_t [N_GROUP-1:0] grp_idx;

  always_comb begin
    cmp_match = '0;
    for (int i = 0; i < N; i++) begin
      cmp_match[i] = vld_r[i] & hold_r[i] & (addr_r[i] == i_cmp_addr);
    end
    for (int g = 0; g < N_GROUP; g++) begin
      grp_hit[g]  = 1'b0;
      grp_woke[g] = 1'b0;
      grp_idx[g]  = '0;
      for (int j = 0; j < GROUP; j++) begin
        if (g * GROUP + j < N) begin
          grp_hit[g] |= cmp_match[g*GROUP+j];
          grp_woke[g] |= cmp_match[g*GROUP+j] & woke_r[g*GROUP+j];
          grp_idx[g] |= cmp_match[g*GROUP+j] ? local_t'(j) : '0;
        end
      end
    end
  end

  logic                 cmp_vld_r;
  logic   [N_GROUP-1:0] grp_hit_r;
  logic   [N_GROUP-1:0] grp_woke_r;
  local_t [N_GROUP-1:0] grp_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_vld_r  <= 1'b0;
      grp_hit_r  <= '0;
      grp_woke_r <= '0;
      grp_idx_r  <= '0;
    end else begin
      cmp_vld_r <= i_cmp_vld;
      if (i_cmp_vld) begin
        grp_hit_r  <= grp_hit;
        grp_woke_r <= grp_woke;
        grp_idx_r  <= grp_idx;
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

  // ---------------------------------------------------------------------------
  // Operation decode
  // ---------------------------------------------------------------------------

  logic op_ins;
  logic op_holder;
  logic op_wait;
  logic op_park;
  logic op_rel;
  logic op_wkp;
  logic op_resend;

  // A waiter is entered as a non-holder so that it already has the line
  // address when the lock reaches it
  assign op_ins    = i_op_vld & (i_op_ins | i_op_wait);
  assign op_holder = i_op_ins & i_op_ins_holder & ~i_op_wait;
  assign op_wait   = i_op_vld & i_op_wait;
  assign op_park   = i_op_vld & i_op_park;
  assign op_rel    = i_op_vld & i_op_rel;
  assign op_wkp    = i_op_vld & i_op_wkp;
  assign op_resend = i_op_vld & i_op_resend;

  // Wakes taken by select this cycle
  logic [N-1:0] popped_hot;

  assign popped_hot = hot(i_wake_snp_pop, snp_trk_r) | hot(i_wake_req_pop, req_trk_r);

  // A run park on a target whose wake is already taken wakes at once, as
  // the target's woken event has passed select and the interlock orders it
  logic run_now;

  assign run_now = op_park & i_op_park_run & ~(woke_r[i_op_on_trk] & ~popped_hot[i_op_on_trk]);

  logic [N-1:0] ins_hot;
  logic [N-1:0] rel_hot;
  logic [N-1:0] park_hot;
  logic [N-1:0] now_hot;
  logic [N-1:0] resend_hot;
  logic [N-1:0] on_hot;

  assign ins_hot    = hot(op_ins, i_op_trk);
  assign rel_hot    = hot(op_rel, i_op_trk) | hot(i_frel_vld, i_frel_trk);
  assign park_hot   = hot(op_park & ~run_now, i_op_trk);
  assign now_hot    = hot(run_now, i_op_trk);
  assign resend_hot = hot(op_resend, i_op_trk);
  assign on_hot     = hot(op_wait, i_op_on_trk);

  // ---------------------------------------------------------------------------
  // Queue reads
  // ---------------------------------------------------------------------------

  // One op can release or wait but not both, so the op side shares one read
  // of the queue pointers between its subject and its target.
  rw_trk_t op_q_trk;
  logic    op_q_holder;
  logic    op_q_queued;
  rw_trk_t op_q_next;
  rw_trk_t op_q_tail;
  logic    fr_q_holder;
  logic    fr_q_queued;
  rw_trk_t fr_q_next;
  rw_trk_t fr_q_tail;

  assign op_q_trk    = op_rel ? i_op_trk : i_op_on_trk;
  assign op_q_holder = hold_r[op_q_trk];
  assign op_q_queued = queued_r[op_q_trk];
  assign op_q_next   = next_r[op_q_trk];
  assign op_q_tail   = tail_r[op_q_trk];
  assign fr_q_holder = hold_r[i_frel_trk];
  assign fr_q_queued = queued_r[i_frel_trk];
  assign fr_q_next   = next_r[i_frel_trk];
  assign fr_q_tail   = tail_r[i_frel_trk];

  // ---------------------------------------------------------------------------
  // Lock handoff and append
  // ---------------------------------------------------------------------------

  // A snoop parked on the released holder for the same line takes the lock
  // and the whole retry queue, lowest ID first. Any other snoop parked there
  // is woken and finds the new holder.
  logic [N_SNP-1:0] op_snp_cand;
  logic [N_SNP-1:0] fr_snp_cand;
  logic [N_SNP-1:0] op_snp_pick;
  logic [N_SNP-1:0] fr_snp_pick;
  logic             op_snp_pass;
  logic             fr_snp_pass;
  logic [    N-1:0] op_snp_hot;
  logic [    N-1:0] fr_snp_hot;

  always_comb begin
    for (int j = 0; j < N_SNP; j++) begin
      op_snp_cand[j] = park_r[SNP_FIRST+j] & park_line_r[SNP_FIRST+j] &
                       ~rel_hot[SNP_FIRST+j] & (park_on_r[SNP_FIRST+j] == i_op_trk);
      fr_snp_cand[j] = park_r[SNP_FIRST+j] & park_line_r[SNP_FIRST+j] &
                       ~rel_hot[SNP_FIRST+j] & (park_on_r[SNP_FIRST+j] == i_frel_trk);
    end
  end

  assign op_snp_pick = op_snp_cand & (~op_snp_cand + 1'b1);
  assign fr_snp_pick = fr_snp_cand & (~fr_snp_cand + 1'b1);
  assign op_snp_pass = op_rel & op_q_holder & (|op_snp_cand);
  assign fr_snp_pass = i_frel_vld & fr_q_holder & (|fr_snp_cand);
  assign op_snp_hot  = op_snp_pass ? {op_snp_pick, SNP_FIRST'(0)} : '0;
  assign fr_snp_hot  = fr_snp_pass ? {fr_snp_pick, SNP_FIRST'(0)} : '0;

  logic         op_pass;
  logic         fr_pass;
  logic [N-1:0] op_pass_hot;
  logic [N-1:0] fr_pass_hot;
  logic [N-1:0] link_hot;

  // Otherwise the first waiter takes the lock and the rest of the queue,
  // whose tail does not move
  logic         op_pass_more;
  logic         fr_pass_more;

  assign op_pass      = op_rel & op_q_holder & op_q_queued & ~op_snp_pass;
  assign fr_pass      = i_frel_vld & fr_q_holder & fr_q_queued & ~fr_snp_pass;
  assign op_pass_hot  = hot(op_pass, op_q_next);
  assign fr_pass_hot  = hot(fr_pass, fr_q_next);
  assign op_pass_more = op_q_next != op_q_tail;
  assign fr_pass_more = fr_q_next != fr_q_tail;

  // A new waiter is linked behind the tail, or behind the holder itself
  // when the queue is empty
  assign link_hot     = hot(op_wait, op_q_queued ? op_q_tail : i_op_on_trk);

  // ---------------------------------------------------------------------------
  // Wake of parked entries
  // ---------------------------------------------------------------------------

  logic         op_wake;
  logic [N-1:0] unpark;

  assign op_wake = op_rel | op_wkp;

  always_comb begin
    unpark = '0;
    for (int i = PARK_FIRST; i < N; i++) begin
      unpark[i] = park_r[i] & ~rel_hot[i] &
                  ((op_wake & (park_on_r[i] == i_op_trk)) |
                   (i_frel_vld & (park_on_r[i] == i_frel_trk)));
    end

    // Only snoops make run parks
    for (int i = SNP_FIRST; i < N; i++) begin
      unpark[i] |= park_r[i] & ~rel_hot[i] & park_run_r[i] &
                   ((i_wake_snp_pop & (park_on_r[i] == snp_trk_r)) |
                    (i_wake_req_pop & (park_on_r[i] == req_trk_r)));
    end
  end
  // ---------------------------------------------------------------------------
  // Wake offers
  // ---------------------------------------------------------------------------

  logic            snp_drop;
  logic            snp_load;
  logic            snp_cand_vld;
  rw_trk_t         snp_cand_trk;
  logic    [N-1:0] snp_take;
  logic            req_drop;
  logic            req_load;
  logic            req_cand_vld;
  rw_trk_t         req_cand_trk;
  logic    [N-1:0] req_take;

  // A released tracker loses its pending wake, and an offer of it is
  // withdrawn, so a later owner of the ID is never woken by mistake.
  rw_prio_enc #(
    .W(N)
  ) u_snp_pick (
    .i_vec(wake_snp_r & ~rel_hot),
    .o_vld(snp_cand_vld),
    .o_idx(snp_cand_trk)
  );

  rw_prio_enc #(
    .W(N)
  ) u_req_pick (
    .i_vec(wake_req_r & ~rel_hot),
    .o_vld(req_cand_vld),
    .o_idx(req_cand_trk)
  );

  assign snp_drop = snp_vld_r & rel_hot[snp_trk_r];
  assign snp_load = ~snp_vld_r | i_wake_snp_pop | snp_drop;
  assign req_drop = req_vld_r & rel_hot[req_trk_r];
  assign req_load = ~req_vld_r | i_wake_req_pop | req_drop;

  always_comb begin
    snp_vld_nxt = snp_vld_r;
    snp_trk_nxt = snp_trk_r;
    snp_take    = '0;
    if (snp_load) begin
      snp_vld_nxt = snp_cand_vld;
      snp_trk_nxt = snp_cand_trk;
      snp_take    = hot(snp_cand_vld, snp_cand_trk);
    end
  end

  always_comb begin
    req_vld_nxt    = req_vld_r;
    req_trk_nxt    = req_trk_r;
    req_resend_nxt = req_resend_r;
    req_take       = '0;
    if (req_load) begin
      req_vld_nxt    = req_cand_vld;
      req_trk_nxt    = req_cand_trk;
      req_resend_nxt = resend_r[req_cand_trk];
      req_take       = hot(req_cand_vld, req_cand_trk);
    end
  end

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------

  logic [N-1:0] pass_hot;
  logic [N-1:0] snp_pass_hot;

  assign pass_hot     = op_pass_hot | fr_pass_hot;
  assign snp_pass_hot = op_snp_hot | fr_snp_hot;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      addr_nxt[i] = ins_hot[i] ? i_op_addr : addr_r[i];
      vld_nxt[i]  = (vld_r[i] & ~rel_hot[i]) | ins_hot[i];

      if (ins_hot[i]) begin
        hold_nxt[i] = op_holder;
      end else begin
        hold_nxt[i] = (hold_r[i] & ~rel_hot[i]) | pass_hot[i] | snp_pass_hot[i];
      end

      next_nxt[i]   = next_r[i];
      tail_nxt[i]   = tail_r[i];
      queued_nxt[i] = queued_r[i];
      if (rel_hot[i] || (ins_hot[i] && !vld_r[i])) begin
        queued_nxt[i] = 1'b0;
      end else if (op_pass_hot[i]) begin
        tail_nxt[i]   = op_q_tail;
        queued_nxt[i] = op_pass_more;
      end else if (fr_pass_hot[i]) begin
        tail_nxt[i]   = fr_q_tail;
        queued_nxt[i] = fr_pass_more;
      end else if (op_snp_hot[i]) begin
        next_nxt[i]   = op_q_next;
        tail_nxt[i]   = op_q_tail;
        queued_nxt[i] = op_q_queued;
      end else if (fr_snp_hot[i]) begin
        next_nxt[i]   = fr_q_next;
        tail_nxt[i]   = fr_q_tail;
        queued_nxt[i] = fr_q_queued;
      end else if (on_hot[i]) begin
        tail_nxt[i]   = i_op_trk;
        queued_nxt[i] = 1'b1;
      end
      if (link_hot[i]) begin
        next_nxt[i] = i_op_trk;
      end

      park_nxt[i]      = 1'b0;
      park_on_nxt[i]   = '0;
      park_line_nxt[i] = 1'b0;
      park_run_nxt[i]  = 1'b0;
      wake_snp_nxt[i]  = 1'b0;
      if (i >= PARK_FIRST) begin
        park_nxt[i]    = (park_r[i] & ~unpark[i] & ~rel_hot[i]) | park_hot[i];
        park_on_nxt[i] = park_hot[i] ? i_op_on_trk : park_on_r[i];
        if (i >= SNP_FIRST) begin
          park_line_nxt[i] = park_hot[i] ? i_op_park_line : park_line_r[i];
          park_run_nxt[i]  = park_hot[i] ? i_op_park_run : park_run_r[i];
        end
        wake_snp_nxt[i] = (wake_snp_r[i] & ~rel_hot[i] & ~snp_take[i]) | unpark[i] | now_hot[i];
      end
      wake_req_nxt[i] = (wake_req_r[i] & ~rel_hot[i] & ~req_take[i]) | pass_hot[i] | resend_hot[i];
      if (resend_hot[i] || pass_hot[i]) begin
        resend_nxt[i] = resend_hot[i];
      end else begin
        resend_nxt[i] = resend_r[i];
      end
      woke_nxt[i] = (woke_r[i] & ~rel_hot[i] & ~popped_hot[i]) | unpark[i] | now_hot[i] |
                    pass_hot[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  // Address, queue pointers and park kinds are only read behind a valid,
  // holder, queued or parked bit, so they are not reset.
  always_ff @(posedge i_clk) begin
    addr_r      <= addr_nxt;
    next_r      <= next_nxt;
    tail_r      <= tail_nxt;
    park_on_r   <= park_on_nxt;
    park_line_r <= park_line_nxt;
    park_run_r  <= park_run_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r        <= '0;
      hold_r       <= '0;
      queued_r     <= '0;
      park_r       <= '0;
      wake_snp_r   <= '0;
      wake_req_r   <= '0;
      resend_r     <= '0;
      woke_r       <= '0;
      snp_vld_r    <= 1'b0;
      snp_trk_r    <= '0;
      req_vld_r    <= 1'b0;
      req_trk_r    <= '0;
      req_resend_r <= 1'b0;
    end else begin
      vld_r        <= vld_nxt;
      hold_r       <= hold_nxt;
      queued_r     <= queued_nxt;
      park_r       <= park_nxt;
      wake_snp_r   <= wake_snp_nxt;
      wake_req_r   <= wake_req_nxt;
      resend_r     <= resend_nxt;
      woke_r       <= woke_nxt;
      snp_vld_r    <= snp_vld_nxt;
      snp_trk_r    <= snp_trk_nxt;
      req_vld_r    <= req_vld_nxt;
      req_trk_r    <= req_trk_nxt;
      req_resend_r <= req_resend_nxt;
    end
  end

  assign o_wake_snp_vld    = snp_vld_r;
  assign o_wake_snp_trk    = snp_trk_r;
  assign o_wake_req_vld    = req_vld_r;
  assign o_wake_req_trk    = req_trk_r;
  assign o_wake_req_resend = req_resend_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Waiter shadow, kept for the checks only
  logic [N-1:0] waiting_r;
  logic [N-1:0] ins_clash;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      waiting_r <= (waiting_r & ~pass_hot & ~rel_hot) | hot(op_wait, i_op_trk);
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      ins_clash[i] = vld_r[i] & hold_r[i] & ~rel_hot[i] & ~ins_hot[i] & (addr_r[i] == i_op_addr);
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
    (op_holder && (addr_r[i_op_trk] == i_op_addr) &&
     (hold_r[i_op_trk] || (!park_r[i_op_trk] && !waiting_r[i_op_trk]))));

  a_target_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_wait || op_park) || (vld_r[i_op_on_trk] && hold_r[i_op_on_trk]));

  a_target_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_wait || op_park) || (i_op_on_trk != i_op_trk));

  a_wait_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !op_wait || (int'(i_op_trk) < WAIT_END));

  a_park_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_park || (int'(i_op_trk) >= PARK_FIRST));

  a_wait_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_wait || (!waiting_r[i_op_trk] && !hold_r[i_op_trk]));

  a_park_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !op_park || !park_r[i_op_trk]);

  a_op_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_rel || !(i_op_ins || i_op_wait || i_op_park || i_op_resend));

  a_rel_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_rel && i_frel_vld) || (i_op_trk != i_frel_trk));

  a_rel_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !op_rel || vld_r[i_op_trk] || park_r[i_op_trk]);

  a_frel_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_frel_vld || vld_r[i_frel_trk] || park_r[i_frel_trk]);

  a_rel_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rel_hot & waiting_r) == '0);

  a_frel_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_op_vld && i_frel_vld) ||
    ((i_frel_trk != i_op_trk) &&
     (!(op_wait || op_park) || (i_frel_trk != i_op_on_trk))));

  a_wake_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (((pass_hot | resend_hot) & wake_req_r) == '0) &&
    (!req_vld_r || !(pass_hot[req_trk_r] || resend_hot[req_trk_r])) &&
    ((unpark & wake_snp_r) == '0) &&
    (!snp_vld_r || !unpark[snp_trk_r]));

  a_snp_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wake_snp_pop || o_wake_snp_vld);

  a_req_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wake_req_pop || o_wake_req_vld);

  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_wake_snp_vld && !i_wake_snp_pop && !snp_drop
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

  a_holder_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hold_r & ~vld_r) == '0);

  // A parked snoop of the released holder's line goes before every waiter
  a_snoop_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(op_pass && (|op_snp_cand)) && !(fr_pass && (|fr_snp_cand)));

  a_snoop_pass_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((op_snp_hot & (op_snp_hot - 1'b1)) == '0) && ((fr_snp_hot & (fr_snp_hot - 1'b1)) == '0) &&
    ((op_snp_hot & fr_snp_hot) == '0));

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

  // Every wake that a holder is given is pending until select takes it
  a_woke_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (woke_r & ~(wake_snp_r | wake_req_r | hot(
      snp_vld_r, snp_trk_r
  ) | hot(
      req_vld_r, req_trk_r
  ))) == '0);

endmodule
