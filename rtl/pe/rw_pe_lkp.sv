// =============================================================================
// rw_pe_lkp.sv
// Engine lookup stage, interlocks and table index
// =============================================================================

module rw_pe_lkp
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_pe_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_peer_lost,

  // Select
  input  logic       i_cand_vld,
  input  rw_pe_sel_t i_cand,
  input  logic       i_take,
  output logic       o_ready,

  // Reads issued for the next lookup
  output logic        o_cmp_vld,
  output rw_addr_t    o_cmp_addr,
  input  logic        i_cmp_hit,
  input  rw_trk_t     i_cmp_holder,
  input  logic        i_cmp_woke,
  input  logic        i_cmp_stale,
  output logic        o_trk_rd_vld,
  output rw_trk_t     o_trk_rd_trk,
  output logic        o_trk_rd_to,
  input  rw_trk_ent_t i_trk_rd_ent,
  input  rw_epoch_t   i_trk_rd_epoch,
  output logic        o_sf_rd_vld,
  output rw_addr_t    o_sf_rd_addr,
  input  logic        i_sf_rd_rdy,
  input  logic        i_sf_hit,
  input  rw_way_t     i_sf_hit_way,
  input  rw_sfway_t   i_sf_hit_ent,
  input  logic        i_sf_alloc_ok,
  input  rw_way_t     i_sf_alloc_way,
  input  logic        i_sf_alloc_vic,
  input  rw_sfway_t   i_sf_alloc_ent,

  // Tracker flops
  input logic      [N_TRK-1:0] i_trk_vld,
  input rw_state_t [N_TRK-1:0] i_trk_state,
  input logic      [N_TRK-1:0] i_trk_rsp_arr,
  input logic                  i_trk_st_vld,
  input rw_trk_t               i_trk_st_trk,

  // Older events and the last fast release
  input rw_pe_tag_t [3:0] i_older,
  input logic             i_rel_last_vld,
  input rw_trk_t          i_rel_last_trk,
  input logic             i_tbl_re,

  // Table read and the next stage
  output logic       o_vld,
  output rw_pe_tag_t o_tag,
  output logic       o_adv,
  output rw_tidx_t   o_tidx,
  output rw_pe_lkp_t o_out
);

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  logic        vld_r;
  rw_pe_sel_t  lkp_r;
  logic        port_r;
  logic        cur_trk_r;
  logic        cur_cmp_r;
  logic        cur_sf_r;
  logic        ent_cap_r;
  rw_trk_ent_t ent_r;
  logic        cur_hent_r;
  rw_trk_t     hent_trk_r;
  logic        want_hent_r;
  rw_trk_t     want_trk_r;

  logic        hold;
  logic        load;

  // ---------------------------------------------------------------------------
  // Event view
  // ---------------------------------------------------------------------------

  rw_trk_ent_t ent_now;
  rw_state_t   own_state;
  logic        wake_snp;
  logic        wake_req;
  logic        replay;
  logic        agent;
  logic        need_trk;
  logic        need_cmp;
  logic        need_sf;
  logic        addr_ok;
  rw_addr_t    line;
  rw_addr_t    line_reg;
  rw_evt_t     evt;
  logic        snoop;
  logic        timeout;

  assign ent_now   = cur_trk_r ? i_trk_rd_ent : ent_r;
  assign own_state = i_trk_state[lkp_r.trk];
  assign wake_snp  = lkp_r.src == SRC_WAKE_SNP;
  assign wake_req  = lkp_r.src == SRC_WAKE_REQ;
  assign snoop     = (lkp_r.src == SRC_FAB_SNP) || (lkp_r.src == SRC_LNK_SNP) || wake_snp;
  assign timeout   = (lkp_r.src == SRC_OTRK_TO) || (lkp_r.src == SRC_ITRK_TO);

  // A resend of an idle tracker is the hardware resend of a request that
  // found no way, so it replays the stored request like a wake
  assign replay    = wake_snp || (wake_req && (!lkp_r.resend || (own_state == ST_IDLE)));

  always_comb begin
    if (lkp_r.is_new) begin
      agent = (lkp_r.src == SRC_LNK_REQ) || (lkp_r.src == SRC_FAB_SNP);
    end else begin
      agent = kind_is_agent(lkp_r.kind);
    end
  end

  assign need_trk = !lkp_r.is_new;
  assign need_cmp = lkp_r.is_new || wake_snp;
  assign need_sf  = agent && (lkp_r.is_new || replay);
  assign addr_ok  = lkp_r.is_new || ent_cap_r;
  assign line     = lkp_r.is_new ? lkp_r.evt.addr : ent_now.addr;
  assign line_reg = lkp_r.is_new ? lkp_r.evt.addr : ent_r.addr;

  always_comb begin
    evt = lkp_r.evt;
    if (replay) begin
      evt.code      = ent_now.code;
      evt.wake      = 1'b1;
      evt.addr      = ent_now.addr;
      evt.node      = ent_now.req_node;
      evt.id        = ent_now.req_id;
      evt.aux_node  = ent_now.aux_node;
      evt.aux_id    = ent_now.aux_id;
      evt.peer_trk  = ent_now.peer_trk;
      evt.peer_slot = ent_now.peer_slot;
      evt.cst       = ent_now.cst;
      evt.dirty     = ent_now.dirty;
      evt.poison    = ent_now.poison;
      evt.nh        = ent_now.nh;
      evt.fwd       = ent_now.fwd;
    end else if (wake_req) begin
      evt.code = agent ? EV_A_RESEND : EV_H_RESEND;
      evt.addr = ent_now.addr;
    end else if (!lkp_r.is_new) begin
      evt.addr = ent_now.addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  // The ports serve lookup only in the cycle after a hold or a stale load.
  // The choice is registered, so the hold never reaches the read addresses.
  // A snoop that meets a holder also reads the holder's entry, after its own
  // entry has been captured, so that rows under t_hold can build from it
  logic    holder_vld;
  rw_trk_t holder;
  logic    hent_need;
  logic    own_have;
  logic    want_hent;
  rw_trk_t want_trk;
  logic    rd_hent;
  logic    cam_vld;
  logic    snp_pend;
  rw_trk_t way_owner;

  // A compare that met a holder in the middle of a lock handoff is not used
  logic    cmp_cur;

  assign cmp_cur    = cur_cmp_r && !i_cmp_stale;

  // A snoop of a back-invalidation victim takes the way's owner as its
  // holder, so the table answers it from the owner's state and victim slot
  assign cam_vld    = need_cmp && cmp_cur && i_cmp_hit;
  assign snp_pend   = snoop && need_sf && cur_sf_r && i_sf_hit && i_sf_hit_ent.pend;
  assign way_owner  = rw_trk_t'(ITRK_BASE) + rw_trk_t'(i_sf_hit_ent.owner);
  assign holder_vld = cam_vld || (need_cmp && cmp_cur && snp_pend);
  assign holder     = snp_pend ? way_owner : i_cmp_holder;
  assign hent_need  = snoop && holder_vld && (holder != lkp_r.trk);

  // The way owner's entry is read only from the registered request, a cycle
  // later than a CAM holder's, to keep the filter read off the address
  assign own_have   = ent_cap_r || cur_trk_r;
  assign want_hent  = cmp_cur ? (snoop && cam_vld && (i_cmp_holder != lkp_r.trk)) : want_hent_r;
  assign want_trk   = cmp_cur ? i_cmp_holder : want_trk_r;
  assign rd_hent    = port_r && want_hent && (!need_trk || own_have);

  always_comb begin
    if (port_r) begin
      o_trk_rd_vld = vld_r && (need_trk || rd_hent);
      o_trk_rd_trk = rd_hent ? want_trk : lkp_r.trk;
      o_trk_rd_to  = vld_r && !rd_hent && timeout;
      o_cmp_vld    = vld_r && need_cmp && addr_ok;
      o_cmp_addr   = line_reg;
      o_sf_rd_vld  = vld_r && need_sf && addr_ok;
      o_sf_rd_addr = line_reg;
    end else begin
      o_trk_rd_vld = i_cand_vld && !i_cand.is_new;
      o_trk_rd_trk = i_cand.trk;
      o_trk_rd_to  = i_cand_vld && ((i_cand.src == SRC_OTRK_TO) || (i_cand.src == SRC_ITRK_TO));
      o_cmp_vld    = i_cand_vld && i_cand.is_new;
      o_cmp_addr   = i_cand.evt.addr;
      o_sf_rd_vld  = i_cand_vld && ((i_cand.src == SRC_LNK_REQ) || (i_cand.src == SRC_FAB_SNP));
      o_sf_rd_addr = i_cand.evt.addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Interlock
  // ---------------------------------------------------------------------------

  logic       fresh;
  logic       own_ok;
  logic       hent_ok;
  logic [3:0] older_hit;
  logic       rel_hit;

  // A woken snoop's own entry is written by nobody while it is parked, so
  // the captured copy stays current while the port reads the holder
  assign own_ok = !need_trk || cur_trk_r || (wake_snp && ent_cap_r);
  // The way owner is never the snoop itself, so its check needs no compare
  // with the event's own tracker and stays short after the filter read
  assign hent_ok = snp_pend ? (cur_hent_r && (hent_trk_r == way_owner)) :
                   (!(snoop && cam_vld && (i_cmp_holder != lkp_r.trk)) ||
                    (cur_hent_r && (hent_trk_r == i_cmp_holder)));
  assign fresh = own_ok && (!need_cmp || cmp_cur) && (!need_sf || cur_sf_r) && hent_ok;

  // The stage just after commit is compared as well, because this event's
  // reads may have been issued in the cycle that stage wrote. Only the CAM
  // holder is compared. A victim's owner works on a line of the victim's
  // filter set, which the set compare covers, and this keeps the filter
  // read off the hold path.
  always_comb begin
    for (int s = 0; s < 4; s++) begin
      older_hit[s] = i_older[s].vld &&
                     ((!lkp_r.is_new && i_older[s].trk_vld && (i_older[s].trk == lkp_r.trk)) ||
                      (cam_vld && i_older[s].trk_vld && (i_older[s].trk == i_cmp_holder)) ||
                      (i_older[s].line == line) ||
                      (agent && i_older[s].agent &&
                       (addr_set(i_older[s].line) == addr_set(line))));
    end
  end

  assign rel_hit = i_rel_last_vld && ((!lkp_r.is_new && (i_rel_last_trk == lkp_r.trk)) ||
                                      (cam_vld && (i_rel_last_trk == i_cmp_holder)));

  assign hold = vld_r && (!fresh || (|older_hit) || rel_hit || i_tbl_re);

  // Reads issued by the port this cycle are current next cycle, so the port
  // goes back to select unless a snoop still waits for its holder. Keeping
  // it longer would make every following event repeat its reads.
  logic port_next;

  // A wake, resend, timeout or peer-lost event taken by select while an
  // older event or a fast release frees its tracker finds the tracker gone
  // once the interlock lets it go. It retires without a transition, as a
  // released tracker has lost its pending events.
  logic internal;
  logic drop;

  assign internal  = lkp_r.src inside {SRC_WAKE_SNP, SRC_WAKE_REQ, SRC_OTRK_TO, SRC_ITRK_TO,
                                       SRC_OTRK_PL, SRC_ITRK_PL};

  // A timeout is dropped when its tracker's age epoch has moved on from the
  // one it carries. The stamp read with the entry holds every write up to
  // the cycle before the read. A write in the cycle of the read is seen here
  // one cycle after commit, and the interlock holds the timeout until the
  // last older write has been seen.
  logic    st_seen_vld_r;
  rw_trk_t st_seen_trk_r;
  logic    to_stale;
  logic    to_stale_r;

  assign to_stale = to_stale_r || (timeout && ((st_seen_vld_r && (st_seen_trk_r == lkp_r.trk)) ||
                                               (cur_trk_r && (i_trk_rd_epoch !=
                                                              rw_epoch_t'(lkp_r.evt.id)))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_seen_vld_r <= 1'b0;
      to_stale_r    <= 1'b0;
    end else begin
      st_seen_vld_r <= i_trk_st_vld;
      to_stale_r    <= !load && vld_r && to_stale;
    end
  end

  always_ff @(posedge i_clk) begin
    st_seen_trk_r <= i_trk_st_trk;
  end

  assign drop      = vld_r && !hold && internal && (!i_trk_vld[lkp_r.trk] || to_stale);
  assign port_next = !port_r || (snoop && need_cmp && !cmp_cur);
  assign o_adv     = vld_r && !hold && !drop;
  assign o_ready   = !vld_r || !hold;
  assign load      = i_take;

  // ---------------------------------------------------------------------------
  // Table index
  // ---------------------------------------------------------------------------

  rw_state_t holder_state;
  rw_state_t key_state;
  rw_fst_e   fst;
  rw_ecode_e key_code;

  assign holder_state = i_trk_state[holder];
  assign fst          = (need_sf && i_sf_hit) ? i_sf_hit_ent.st : FST_I;

  always_comb begin
    if (lkp_r.is_new) begin
      key_state = holder_vld ? holder_state : ST_IDLE;
    end else if (wake_snp) begin
      key_state = (holder_vld && (holder != lkp_r.trk)) ? holder_state : ST_IDLE;
    end else begin
      key_state = own_state;
    end
  end

  always_comb begin
    if (need_sf && code_folds(evt.code)) begin
      key_code = rw_ecode_e'(ECODE_W'(evt.code) + ECODE_W'(fst));
    end else begin
      key_code = evt.code;
    end
  end

  assign o_tidx = {key_state, key_code};

  // ---------------------------------------------------------------------------
  // Hardware cases
  // ---------------------------------------------------------------------------

  logic      plost;
  logic      snoop_kind;
  logic      holder_woke;
  logic      park_run;
  logic      park_arr;
  logic      park_pend;
  logic      idle_wait;
  logic      no_way;
  rw_pe_hw_e hw;
  rw_trk_t   hw_on;
  logic      hw_line;
  logic      hw_run;

  assign plost = i_peer_lost && ((lkp_r.src == SRC_FAB_REQ) || (lkp_r.src == SRC_FAB_SNP));

  // Parked requests are woken on the snoop port too, so the kind decides
  assign snoop_kind = lkp_r.is_new ? snoop :
                      ((lkp_r.kind == KIND_SNP_OUT) || (lkp_r.kind == KIND_SNP_IN));

  // A holder whose lock handoff or parked wake is not yet taken has not run,
  // so its state says nothing of the line. A snoop parks until select takes
  // that wake, and is then keyed again behind it.
  // The woken flag is the CAM holder's, so a snoop keyed on a victim's way
  // owner does not use it
  assign holder_woke = cam_vld && !snp_pend && (i_cmp_holder != lkp_r.trk) && i_cmp_woke;
  assign park_run = snoop_kind && holder_woke;

  assign park_arr = snoop && holder_vld && (holder != lkp_r.trk) && i_trk_rsp_arr[holder];

  // A new request with a holder goes to the table, which makes it wait
  assign park_pend = need_sf && i_sf_hit && i_sf_hit_ent.pend && !snoop &&
                     (!lkp_r.is_new || !holder_vld);

  // The lock passes to the oldest waiter before that waiter replays, so a
  // holder in state 0 is a request not yet started. A new request queues
  // behind it here, because the table reads state 0 as a free line.
  assign idle_wait = lkp_r.is_new && !snoop && holder_vld &&
                     ((holder_state == ST_IDLE) || i_cmp_woke);

  assign no_way = need_sf && code_allocates(
      evt.code
  ) && !i_sf_hit && !i_sf_alloc_ok && (!lkp_r.is_new || !holder_vld);

  always_comb begin
    hw      = HW_NONE;
    hw_on   = holder;
    hw_line = 1'b0;
    hw_run  = 1'b0;
    if (plost) begin
      hw = HW_PLOST;
    end else if (idle_wait) begin
      hw = HW_WAIT;
    end else if (park_run) begin
      hw      = HW_PARK;
      hw_line = 1'b1;
      hw_run  = 1'b1;
    end else if (park_arr) begin
      hw      = HW_PARK;
      hw_line = snoop_kind && !snp_pend;
    end else if (park_pend) begin
      hw    = HW_PARK;
      hw_on = rw_trk_t'(ITRK_BASE) + rw_trk_t'(i_sf_hit_ent.owner);
    end else if (no_way) begin
      hw = HW_RESEND;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    o_out              = '0;
    o_out.src          = lkp_r.src;
    o_out.is_new       = lkp_r.is_new;
    o_out.kind         = lkp_r.kind;
    o_out.trk          = lkp_r.trk;
    o_out.slot0        = lkp_r.slot0;
    o_out.slot1        = lkp_r.slot1;
    o_out.evt          = evt;
    o_out.replay       = replay;
    o_out.agent        = agent;
    o_out.line         = line;
    o_out.ent          = lkp_r.is_new ? '0 : ent_now;
    o_out.tidx         = o_tidx;
    o_out.holder_vld   = holder_vld;
    o_out.holder       = holder;
    o_out.holder_line  = !snp_pend;
    o_out.sf_vld       = need_sf;
    o_out.sf_hit       = i_sf_hit;
    o_out.sf_hit_way   = i_sf_hit_way;
    o_out.sf_hit_ent   = i_sf_hit_ent;
    o_out.sf_alloc_ok  = i_sf_alloc_ok;
    o_out.sf_alloc_way = i_sf_alloc_way;
    o_out.sf_alloc_vic = i_sf_alloc_vic;
    o_out.sf_alloc_ent = i_sf_alloc_ent;
    o_out.hw           = hw;
    o_out.hw_on        = hw_on;
    o_out.hw_line      = hw_line;
    o_out.hw_run       = hw_run;
    o_out.hent_vld     = hent_need;
    o_out.hent         = i_trk_rd_ent;
  end

  assign o_vld            = vld_r;
  assign o_tag.vld        = vld_r;
  assign o_tag.trk_vld    = !lkp_r.is_new;
  assign o_tag.trk        = lkp_r.trk;
  assign o_tag.line       = line;
  assign o_tag.agent      = agent;
  assign o_tag.holder_vld = holder_vld;
  assign o_tag.holder     = holder;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r       <= 1'b0;
      port_r      <= 1'b0;
      cur_trk_r   <= 1'b0;
      cur_cmp_r   <= 1'b0;
      cur_sf_r    <= 1'b0;
      ent_cap_r   <= 1'b0;
      cur_hent_r  <= 1'b0;
      want_hent_r <= 1'b0;
    end else if (load) begin
      vld_r       <= 1'b1;
      cur_trk_r   <= !port_r && !i_cand.is_new;
      cur_cmp_r   <= !port_r && i_cand.is_new;
      cur_sf_r    <= !port_r && o_sf_rd_vld && i_sf_rd_rdy;
      ent_cap_r   <= 1'b0;
      cur_hent_r  <= 1'b0;
      want_hent_r <= 1'b0;
    end else if (hold) begin
      port_r     <= port_next;
      cur_trk_r  <= port_r && o_trk_rd_vld && !rd_hent;
      cur_cmp_r  <= port_r && o_cmp_vld;
      cur_sf_r   <= port_r && o_sf_rd_vld && i_sf_rd_rdy;
      cur_hent_r <= rd_hent;
      if (cur_trk_r) begin
        ent_cap_r <= 1'b1;
      end
      if (cmp_cur) begin
        want_hent_r <= hent_need;
      end
    end else begin
      vld_r  <= 1'b0;
      port_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      lkp_r <= i_cand;
    end
    if (hold && cur_trk_r) begin
      ent_r <= i_trk_rd_ent;
    end
    if (hold && cmp_cur) begin
      want_trk_r <= holder;
    end
    if (rd_hent) begin
      hent_trk_r <= want_trk;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_load_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> o_ready);

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |=> vld_r && $stable(lkp_r));

  // An event leaves lookup only with current reads and no older match
  a_adv_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv |-> fresh && !(|older_hit) && !rel_hit && !i_tbl_re);

  a_drop_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> !lkp_r.is_new && internal);

  a_stale_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) to_stale |-> timeout);

  a_port_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_r |-> vld_r);

  // A pending way always belongs to a request still at work
  a_pend_owner_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && snp_pend |-> (i_trk_state[way_owner] != ST_IDLE) && hent_ok);

  // No new event, and no woken snoop, is keyed on a holder whose wake is
  // pending
  a_no_key_on_woke :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && holder_woke && (lkp_r.is_new || snoop_kind) |-> (hw != HW_NONE));
`endif

endmodule
