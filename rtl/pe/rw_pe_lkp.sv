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
  input logic i_peer_absent,

  // Select
  input  logic       i_pick_vld,
  input  logic       i_pick_new,
  input  logic       i_pick_sf,
  input  logic       i_pick_to_otrk,
  input  logic       i_pick_to_itrk,
  input  rw_addr_t   i_pick_addr,
  input  rw_trk_t    i_pick_trk,
  input  logic       i_pick_otrk,
  input  logic       i_pick_itrk,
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
  input  logic        i_cmp_handoff,
  output logic        o_trk_rd_vld,
  output rw_trk_t     o_trk_rd_trk,
  output logic        o_otrk_rd_vld,
  output logic        o_itrk_rd_vld,
  output logic        o_trk_rd_to,
  output rw_trk_t     o_trk_rd_to_trk,
  output logic        o_otrk_rd_offer,
  output logic        o_itrk_rd_offer,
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
  input logic      [N_TRK-1:0] i_lock_hold,
  input logic                  i_trk_st_vld,
  input rw_trk_t               i_trk_st_trk,
  input logic                  i_moved_vld,
  input rw_trk_t               i_moved_trk,

  // Older events and the last fast release
  input rw_pe_tag_t [3:0] i_older,
  input logic             i_rel_last_vld,
  input rw_trk_t          i_rel_last_trk,
  input logic             i_rel_now_vld,
  input rw_trk_t          i_rel_now_trk,
  input logic             i_tbl_re,

  // Table read and the next stage
  output logic       o_vld,
  output rw_pe_tag_t [1:0] o_ent_tag,
  output logic       o_tbl_rd,
  output logic       o_adv,
  output rw_tidx_t   o_tidx,
  output rw_pe_lkp_t o_out
);

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  rw_pe_sel_t [1:0] entry_r;
  logic       [1:0] entry_vld_r;
  logic             head_r;
  logic             vld_r;
  rw_pe_sel_t       lkp;
  logic             skid_vld;
  rw_pe_sel_t       skid;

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
  logic        leave;
  logic        head_nxt;
  logic        tgt;

  // Lookup entry and skid entry
  assign vld_r    = entry_vld_r[head_r];
  assign lkp      = entry_r[head_r];
  assign skid_vld = entry_vld_r[!head_r];
  assign skid     = entry_r[!head_r];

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
  logic        moved;

  assign ent_now   = cur_trk_r ? i_trk_rd_ent : ent_r;
  assign own_state = i_trk_state[lkp.trk];
  assign wake_snp  = lkp.src == SRC_WAKE_SNP;
  assign wake_req  = lkp.src == SRC_WAKE_REQ;
  // Parked inbound requests are woken on the snoop port too, so a wake is a
  // snoop only by its tracker's kind
  assign snoop     = (lkp.src == SRC_FAB_SNP) || (lkp.src == SRC_LNK_SNP) ||
                     (wake_snp && kind_is_snoop(lkp.kind));
  assign timeout   = src_is_timeout(lkp.src);

  // A resend of an idle tracker is the hardware resend of a request that
  // found no way, so it replays the stored request like a wake
  assign replay    = wake_snp || (wake_req && (!lkp.resend || (own_state == ST_IDLE)) && !moved);

  always_comb begin
    if (lkp.is_new) begin
      agent = (lkp.src == SRC_LNK_REQ) || (lkp.src == SRC_FAB_SNP);
    end else begin
      agent = kind_is_agent(lkp.kind);
    end
  end

  assign need_trk = !lkp.is_new;
  assign need_cmp = lkp.is_new || wake_snp;
  assign need_sf  = agent && (lkp.is_new || replay);
  assign addr_ok  = lkp.is_new || ent_cap_r;
  assign line     = lkp.is_new ? lkp.evt.addr : ent_now.addr;
  assign line_reg = lkp.is_new ? lkp.evt.addr : ent_r.addr;

  always_comb begin
    evt = lkp.evt;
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
    end else if (!lkp.is_new) begin
      evt.addr = ent_now.addr;
      // A shared copy is clean, so the peer-lost event of a tracker whose
      // victim was shown shared runs as the clean answer of its BackInv
      if ((lkp.src == SRC_ITRK_PL) && (lkp.kind == KIND_ITRK) && ent_now.vshared) begin
        evt.code = EV_A_L_SNPRSP;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  // The port serves the lookup entry only in the cycle after a hold or after
  // it moved up without current reads, then the skid entry, then select. The
  // choice is registered, so the hold never reaches the read addresses.
  // A new event or a snoop that meets a holder also reads the holder's
  // entry, after its own entry has been captured, so that rows under t_hold
  // can build from it
  logic    hent_ev;
  logic    holder_vld;
  rw_trk_t holder;
  logic    hent_need;
  logic    own_have;
  logic    want_hent;
  rw_trk_t want_trk;
  logic    rd_hent;
  logic    cam_vld;
  logic    snp_pend_ev;
  logic    snp_pend;
  rw_trk_t way_owner;

  // A compare that met a holder in the middle of a lock handoff is not used
  logic    cmp_cur;

  assign cmp_cur    = cur_cmp_r && !i_cmp_stale;

  // A snoop of a back-invalidation victim takes the way's owner as its
  // holder, so the table answers it from the owner's state and victim slot
  assign cam_vld     = need_cmp && cmp_cur && i_cmp_hit;
  assign snp_pend_ev = snoop && need_sf && cur_sf_r;
  assign snp_pend    = snp_pend_ev && i_sf_hit && i_sf_hit_ent.pend;
  assign way_owner   = rw_trk_t'(ITRK_BASE) + rw_trk_t'(i_sf_hit_ent.owner);
  assign holder_vld  = cam_vld || (need_cmp && cmp_cur && snp_pend);
  assign holder      = snp_pend ? way_owner : i_cmp_holder;
  assign hent_ev     = snoop || lkp.is_new;
  assign hent_need   = hent_ev && holder_vld && (holder != lkp.trk);

  // The holder's entry is read only from the registered request, a cycle
  // after the compare, to keep the CAM encode off the tracker read address
  assign own_have   = ent_cap_r || cur_trk_r;
  assign want_hent  = want_hent_r;
  assign want_trk   = want_trk_r;

  // Reads not for the lookup entry go to the skid entry or the candidate.
  // The CAM and the filter read for select's pick before the release block
  // is known, and the read counts only if the pick is taken. The register
  // that the port serves is named by the flop that chooses the address copy,
  // and the lookup entry's tracker reads are formed from that register too,
  // because the lookup register flop reaches every field of both entries
  // through a long buffer chain.
  logic       both;
  logic       iss_ok;
  logic       iss_reg;
  logic       rd_ent_r;
  logic       rd_vld;
  rw_pe_src_e rd_src;
  logic       rd_new;
  rw_trk_t    rd_trk;

  assign rd_vld  = entry_vld_r[rd_ent_r];
  assign rd_src  = entry_r[rd_ent_r].src;
  assign rd_new  = entry_r[rd_ent_r].is_new;
  assign rd_trk  = entry_r[rd_ent_r].trk;
  assign rd_hent = port_r && want_hent && (rd_new || own_have);

  assign both    = vld_r && skid_vld;
  assign iss_ok  = port_r || both || i_take;
  assign iss_reg = port_r ? head_r : (vld_r ? !head_r : head_r);

  always_comb begin
    o_otrk_rd_offer = 1'b0;
    o_itrk_rd_offer = 1'b0;
    if (port_r) begin
      o_trk_rd_vld = rd_vld && (!rd_new || rd_hent);
      o_trk_rd_trk = rd_hent ? want_trk : rd_trk;
      o_trk_rd_to  = rd_vld && !rd_hent && src_is_timeout(rd_src);
      o_cmp_vld    = vld_r && need_cmp && addr_ok;
      o_sf_rd_vld  = vld_r && need_sf && addr_ok;
    end else if (both) begin
      o_trk_rd_vld = !rd_new;
      o_trk_rd_trk = rd_trk;
      o_trk_rd_to  = src_is_timeout(rd_src);
      o_cmp_vld    = rd_new;
      o_sf_rd_vld  = (rd_src == SRC_LNK_REQ) || (rd_src == SRC_FAB_SNP);
    end else begin
      o_trk_rd_vld    = i_cand_vld && !i_pick_new;
      o_trk_rd_trk    = i_pick_trk;
      o_trk_rd_to     = 1'b0;
      o_otrk_rd_offer = i_cand_vld && i_pick_to_otrk;
      o_itrk_rd_offer = i_cand_vld && i_pick_to_itrk;
      o_cmp_vld       = i_pick_vld && i_pick_new;
      o_sf_rd_vld     = i_pick_vld && i_pick_sf;
    end
  end

  // Each bank's entry read enable and stamp address avoid the pick's
  // tracker ID. For a lookup register the bank is decoded from that
  // register's tracker, and for the candidate select gives it per bank. A
  // timeout read for the candidate is always for the entry in its bank's
  // offer register. One for a lookup register, which was taken earlier and
  // may be held or replayed, names the register that the port serves.
  logic    reg_rd;
  logic    reg_vld;
  rw_trk_t reg_trk;
  logic    reg_otrk;
  logic    reg_itrk;

  assign reg_rd   = port_r || both;
  assign reg_vld  = port_r ? (rd_vld && (!rd_new || rd_hent)) : !rd_new;
  assign reg_trk  = (port_r && rd_hent) ? want_trk : rd_trk;
  assign reg_otrk = trk_in_otrk(reg_trk);
  assign reg_itrk = trk_in_itrk(reg_trk);

  always_comb begin
    if (reg_rd) begin
      o_otrk_rd_vld = reg_vld && reg_otrk;
      o_itrk_rd_vld = reg_vld && reg_itrk;
    end else begin
      o_otrk_rd_vld = i_cand_vld && !i_pick_new && i_pick_otrk;
      o_itrk_rd_vld = i_cand_vld && !i_pick_new && i_pick_itrk;
    end
  end

  assign o_trk_rd_to_trk = rd_trk;

  // Each entry keeps a copy of its line address, loaded when the event is
  // taken and again when its own tracker entry arrives. The CAM operand and
  // the filter address of an entry are read from that copy, so they pass
  // one select from flops and never the entry or tracker multiplexers.
  rw_addr_t [1:0] rd_addr_r;
  logic           rd_from_ent;

  assign rd_from_ent  = port_r || (&entry_vld_r);
  assign o_cmp_addr   = rd_from_ent ? rd_addr_r[rd_ent_r] : i_pick_addr;
  assign o_sf_rd_addr = o_cmp_addr;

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
                   (!(hent_ev && cam_vld && (i_cmp_holder != lkp.trk)) ||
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
                     ((!lkp.is_new && i_older[s].trk_vld && (i_older[s].trk == lkp.trk)) ||
                      (cam_vld && i_older[s].trk_vld && (i_older[s].trk == i_cmp_holder)) ||
                      (i_older[s].line == line) ||
                      (agent && i_older[s].agent &&
                       (addr_set(i_older[s].line) == addr_set(line))));
    end
  end

  // A release of this cycle never names the entry's own tracker, which
  // blocks it, but it may name the holder that the entry is keyed on
  assign rel_hit = (i_rel_last_vld && ((!lkp.is_new && (i_rel_last_trk == lkp.trk)) ||
                                       (cam_vld && (i_rel_last_trk == i_cmp_holder)))) ||
                   (i_rel_now_vld && holder_vld && (i_rel_now_trk == holder));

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

  assign internal  = lkp.src inside {SRC_WAKE_SNP, SRC_WAKE_REQ, SRC_OTRK_TO, SRC_ITRK_TO,
                                       SRC_OTRK_PL, SRC_ITRK_PL};

  // A timeout is dropped when its tracker's age epoch has moved on from the
  // one it carries. The stamp read with the entry holds every write up to
  // the cycle before the read. A write in the cycle of the read is seen here
  // one cycle after commit, and the interlock holds the timeout until the
  // last older write has been seen. Both entries watch the writes, because
  // the skid entry can wait there while an older event of its tracker
  // commits.
  logic       epoch_moved;
  logic       st_seen_vld_r;
  rw_trk_t    st_seen_trk_r;
  logic [1:0] entry_stale;
  logic [1:0] to_stale_r;
  logic       to_stale;

  assign epoch_moved = timeout && cur_trk_r && (i_trk_rd_epoch != rw_epoch_t'(lkp.evt.id));

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      entry_stale[e] = to_stale_r[e] ||
                       (src_is_timeout(entry_r[e].src) &&
                        st_seen_vld_r && (st_seen_trk_r == entry_r[e].trk)) ||
                       ((1'(e) == head_r) && epoch_moved);
    end
  end

  assign to_stale = entry_stale[head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_seen_vld_r <= 1'b0;
      to_stale_r    <= '0;
    end else begin
      st_seen_vld_r <= i_trk_st_vld;
      for (int e = 0; e < 2; e++) begin
        to_stale_r[e] <= !(i_take && (tgt == 1'(e))) && entry_vld_r[e] && entry_stale[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    st_seen_trk_r <= i_trk_st_trk;
  end

  // A resend whose tracker was moved to another state by its own row is
  // keyed in state 0. The conflict unit marks one still pending or on offer,
  // and lookup marks one taken before that commit, in either entry.
  logic       moved_seen_vld_r;
  rw_trk_t    moved_seen_trk_r;
  logic [1:0] entry_moved;
  logic [1:0] moved_r;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      entry_moved[e] = moved_r[e] || entry_r[e].moved ||
                       ((entry_r[e].src == SRC_WAKE_REQ) && entry_r[e].resend &&
                        moved_seen_vld_r && (moved_seen_trk_r == entry_r[e].trk));
    end
  end

  assign moved = entry_moved[head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_seen_vld_r <= 1'b0;
      moved_r          <= '0;
    end else begin
      moved_seen_vld_r <= i_moved_vld;
      for (int e = 0; e < 2; e++) begin
        moved_r[e] <= !(i_take && (tgt == 1'(e))) && entry_vld_r[e] && entry_moved[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    moved_seen_trk_r <= i_moved_trk;
  end

  // Select gives a freed tracker to a new event one cycle after the free,
  // so it can reach the skid entry while this entry waits for that tracker.
  // The valid bit is then set again, and only the skid entry shows the free.
  logic realloc;

  assign realloc   = skid_vld && skid.is_new && (skid.trk == lkp.trk);

  // A lock handoff that select took just before a snoop took the lock from
  // its waiter no longer holds the lock. It retires, and the waiter is
  // handed the lock again when the snoop releases it.
  logic handoff_lost;

  assign handoff_lost = wake_req && !lkp.resend && !i_lock_hold[lkp.trk];
  assign drop      = vld_r && !hold && internal &&
                     (!i_trk_vld[lkp.trk] || realloc || to_stale || handoff_lost);
  // A snoop keeps the port while its compare or its holder's entry is owed
  assign port_next = !port_r || (snoop && need_cmp && (!cmp_cur || (hent_need && !hent_ok)));
  assign o_adv     = vld_r && !hold && !drop;
  assign o_ready   = !both;
  assign o_tbl_rd  = vld_r;

  // Entry movement, from the hold to narrow flops only
  assign leave    = vld_r && !hold;
  assign head_nxt = leave ? !head_r : head_r;
  assign tgt      = vld_r ? !head_r : head_r;

  // ---------------------------------------------------------------------------
  // Table index
  // ---------------------------------------------------------------------------

  // While CTRL.PEER_ABSENT is set a local snoop is keyed as after peer loss
  // on an exclusive line, so it is answered with poisoned data.
  // The flag is sampled in the cycle the snoop leaves lookup. A snoop of a
  // pending way is keyed on the way's owner instead, here and after peer
  // loss, because the owner may hold the victim's dirty data and must see
  // the snoop to end its WriteBack stale. One with an undefined opcode is
  // not keyed on the owner and keeps the peer-lost completion.
  logic err_new;

  assign err_new = lkp.is_new && code_is_err(evt.code);

  // Both possible holders' states are read in parallel, so the filter's
  // pending bit only picks one. The same holds for their arrived flags and
  // their compare with the event's own tracker.
  rw_state_t cam_state;
  rw_state_t owner_state;
  rw_state_t holder_state;
  logic      cam_arr;
  logic      owner_arr;
  logic      cam_other;
  logic      owner_other;

  assign cam_state    = i_trk_state[i_cmp_holder];
  assign holder_state = snp_pend ? owner_state : cam_state;
  assign cam_arr      = i_trk_rsp_arr[i_cmp_holder];
  assign cam_other    = i_cmp_holder != lkp.trk;
  assign owner_other  = way_owner != lkp.trk;

  // The owner's entries are read through a one-hot decode of the owner,
  // which keeps the load on each late owner bit low
  logic [N_ITRK-1:0] owner_hot;

  always_comb begin
    owner_hot                      = '0;
    owner_hot[i_sf_hit_ent.owner] = 1'b1;
    owner_state                    = '0;
    owner_arr                      = 1'b0;
    for (int t = 0; t < N_ITRK; t++) begin
      owner_state |= i_trk_state[ITRK_BASE+t] & {STATE_W{owner_hot[t]}};
      owner_arr   |= i_trk_rsp_arr[ITRK_BASE+t] & owner_hot[t];
    end
  end

  // The state part of the key is formed for both holders, and the filter
  // result picks one in the last gate before the table address
  logic      cam_key;
  logic      owner_key;
  rw_state_t base_state;
  rw_state_t key_state;

  always_comb begin
    if (lkp.is_new) begin
      cam_key   = cam_vld;
      owner_key = need_cmp && cmp_cur;
    end else begin
      cam_key   = wake_snp && snoop && cam_vld && cam_other;
      owner_key = wake_snp && snoop && need_cmp && cmp_cur && owner_other;
    end
    if (lkp.is_new || (wake_snp && snoop) || moved) begin
      base_state = ST_IDLE;
    end else begin
      base_state = own_state;
    end
  end

  assign key_state = snp_pend ? (owner_key ? owner_state : base_state) :
                                (cam_key ? cam_state : base_state);

  // The four folded codes are formed ahead of the filter result, which then
  // only selects one
  rw_ecode_e [3:0] fold_code;

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      fold_code[f] = rw_ecode_e'(ECODE_W'(evt.code) + ECODE_W'(f));
    end
  end

  // ---------------------------------------------------------------------------
  // Hardware cases
  // ---------------------------------------------------------------------------

  logic skid_wake;
  logic cmp_woke;
  logic cmp_handoff;
  logic snoop_kind;

  // A wake taken into the skid entry has left its offer but not yet run, so
  // its tracker still counts as woken for the older entry in lookup
  assign skid_wake = skid_vld && ((skid.src == SRC_WAKE_SNP) ||
                                  ((skid.src == SRC_WAKE_REQ) && !skid.resend));
  assign cmp_woke  = i_cmp_woke || (skid_wake && (skid.trk == i_cmp_holder));

  // The same for the lock handoff alone
  assign cmp_handoff = i_cmp_handoff || (skid_vld && (skid.src == SRC_WAKE_REQ) && !skid.resend &&
                                         (skid.trk == i_cmp_holder));

  // Snoop by tracker kind, whichever port woke it
  assign snoop_kind = lkp.is_new ? snoop : kind_is_snoop(lkp.kind);

  // The filter result and the way owner's flags come late in the cycle. The
  // code part of the key and the hardware case are therefore formed for
  // each outcome, and the late terms select one in the last gates before the
  // table address and the table read register. The outcomes are a miss, a
  // hit, and a pending hit whose owner does or does not park a snoop on an
  // arrived answer.
  localparam int N_SF_CASE = 4;

  rw_pe_key_t [N_SF_CASE-1:0] key_case;
  rw_pe_key_t                 key;
  logic                       owner_park;

  assign owner_park = owner_arr && owner_other;

  for (genvar c = 0; c < N_SF_CASE; c++) begin : g_sf
    localparam logic HIT        = c != 0;
    localparam logic PEND       = c >= 2;
    localparam logic OWNER_PARK = c == 3;

    logic       pend;
    logic       hvld;
    logic       park_run;
    logic       park_arr;
    logic       park_pend;
    logic       idle_wait;
    logic       pin_busy;
    logic       no_way;
    rw_pe_key_t k;

    assign pend = snp_pend_ev && HIT && PEND;
    assign hvld = cam_vld || (need_cmp && cmp_cur && pend);

    always_comb begin
      k            = '0;
      k.pend_key   = pend && !err_new;
      k.absent_snp = i_peer_absent && (lkp.src == SRC_FAB_SNP) && !k.pend_key;
      k.fst        = k.absent_snp ? FST_E : ((need_sf && HIT) ? i_sf_hit_ent.st : FST_I);

      if (need_sf && code_folds(evt.code)) begin
        k.key_code = fold_code[k.fst];
      end else begin
        k.key_code = evt.code;
      end

      // A request of a held line queues behind its holder even after peer
      // loss, or it would be answered inside the window of an older
      // requester
      k.plost = (i_peer_lost && (((lkp.src == SRC_FAB_REQ) && !hvld) ||
                                 ((lkp.src == SRC_FAB_SNP) && !k.pend_key))) || k.absent_snp;

      // A holder whose lock handoff or parked wake is not yet taken has not
      // run, so its state says nothing of the line. A snoop parks until
      // select takes that wake, and is then keyed again behind it.
      // The woken flag is the CAM holder's, so a snoop keyed on a victim's
      // way owner does not use it
      k.holder_woke = cam_vld && !pend && cam_other && cmp_woke;

      // An inbound request in state 0 has not run, and with its line invalid
      // in the filter the peer holds no copy. An agent-side snoop is keyed
      // past it and answered at once, because the request replays only with
      // room in every output queue and a run park would make the snoop wait
      // for request credit.
      k.woke_past = snoop_kind && need_sf && (trk_kind(i_cmp_holder) == KIND_ITRK) &&
                    (cam_state == ST_IDLE) && (k.fst == FST_I);

      // A request in state 0 whose lock handoff select has not taken has not
      // run either. The snoop claims the lock ahead of it and is keyed as on
      // a free line, and the request waits behind the snoop.
      k.claim  = snoop_kind && k.holder_woke && cmp_handoff && !k.woke_past &&
                 !kind_is_snoop(trk_kind(i_cmp_holder)) && (cam_state == ST_IDLE);
      park_run = snoop_kind && k.holder_woke && !k.woke_past && !k.claim;

      park_arr = snoop && hvld && (pend ? OWNER_PARK : (cam_other && cam_arr));

      // A new request with a holder goes to the table, which makes it wait.
      // A woken request can still find its way pending, because the row of a
      // dirty victim answer wakes it before the victim's WriteBack is sent.
      park_pend = need_sf && HIT && PEND && !snoop && (!lkp.is_new || !hvld);

      // The lock passes to the oldest waiter before that waiter replays, so a
      // holder in state 0 is a request not yet started. A new request queues
      // behind it here, because the table reads state 0 as a free line. Only
      // a snoop is keyed on a way owner, so the holder is the CAM's.
      idle_wait = lkp.is_new && !snoop && cam_vld && ((cam_state == ST_IDLE) || cmp_woke);

      // A request that runs as its line's holder finds its way pinned only by
      // a snoop entry that does not hold the lock (one forwarded past a
      // granted tracker in A_GR_X). The snoop's answer will write that way and
      // clear the one pin bit, so the request is put back until it has.
      pin_busy = need_sf && HIT && !PEND && !snoop && i_sf_hit_ent.pin &&
                 (!lkp.is_new || !hvld);

      no_way = need_sf && code_allocates(evt.code) && !HIT && !i_sf_alloc_ok &&
               (!lkp.is_new || !hvld);

      // A new event with an undefined opcode runs as an invalid row. Its
      // holder says nothing about it, so it never waits, parks or resends.
      k.hw    = HW_NONE;
      k.hw_on = pend ? way_owner : i_cmp_holder;
      if (k.plost) begin
        k.hw = HW_PLOST;
      end else if (err_new) begin
        k.hw = HW_NONE;
      end else if (idle_wait) begin
        k.hw = HW_WAIT;
      end else if (park_run) begin
        k.hw      = HW_PARK;
        k.hw_line = 1'b1;
        k.hw_run  = 1'b1;
      end else if (park_arr) begin
        k.hw      = HW_PARK;
        k.hw_line = snoop_kind && !pend;
      end else if (park_pend) begin
        k.hw    = HW_PARK;
        k.hw_on = way_owner;
      end else if (pin_busy || no_way) begin
        k.hw = HW_RESEND;
      end

      k.claim_key  = k.claim && (k.hw == HW_NONE);
      k.holder_vld = hvld && !k.claim_key;
    end

    assign key_case[c] = k;
  end

  // The hit comes after the pending bit, and the owner's flags after both
  always_comb begin
    if (i_sf_hit && i_sf_hit_ent.pend) begin
      key = owner_park ? key_case[3] : key_case[2];
    end else begin
      key = i_sf_hit ? key_case[1] : key_case[0];
    end
  end

  rw_fst_e   fst;
  rw_ecode_e key_code;
  logic      pend_key;
  logic      absent_snp;
  logic      plost;
  logic      holder_woke;
  logic      woke_past;
  logic      claim;
  logic      claim_key;
  rw_pe_hw_e hw;
  rw_trk_t   hw_on;
  logic      hw_line;
  logic      hw_run;

  assign fst         = key.fst;
  assign key_code    = key.key_code;
  assign pend_key    = key.pend_key;
  assign absent_snp  = key.absent_snp;
  assign plost       = key.plost;
  assign holder_woke = key.holder_woke;
  assign woke_past   = key.woke_past;
  assign claim       = key.claim;
  assign claim_key   = key.claim_key;
  assign hw          = key.hw;
  assign hw_on       = key.hw_on;
  assign hw_line     = key.hw_line;
  assign hw_run      = key.hw_run;

  assign o_tidx = {key_state, key_code};

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    o_out              = '0;
    o_out.src          = lkp.src;
    o_out.is_new       = lkp.is_new;
    o_out.kind         = lkp.kind;
    o_out.trk          = lkp.trk;
    o_out.slot0        = lkp.slot0;
    o_out.slot1        = lkp.slot1;
    o_out.evt          = evt;
    o_out.replay       = replay;
    o_out.agent        = agent;
    o_out.line         = line;
    o_out.ent          = lkp.is_new ? '0 : ent_now;
    o_out.tidx         = o_tidx;
    o_out.holder_vld   = key.holder_vld;
    o_out.holder       = holder;
    o_out.holder_line  = !snp_pend;
    o_out.sf_vld       = need_sf;
    o_out.sf_hit       = i_sf_hit && !absent_snp;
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
    o_out.claim        = claim_key;
    o_out.hent_vld     = hent_need;
    o_out.hent         = i_trk_rd_ent;

    // A snoop completed for a lost or absent peer carries the state it was
    // keyed on, which is exclusive while the peer is absent. The swept
    // filter holds no line then, so the window passes on no hit.
    if (plost && (lkp.src == SRC_FAB_SNP)) begin
      o_out.sf_hit_ent.st = fst;
    end
  end

  assign o_vld = vld_r || skid_vld;

  // Fast release sees only the own trackers of the two entries. Which entry
  // is the lookup entry does not matter to it, so the tags go in register
  // order and keep the lookup register flop off its compares.
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      o_ent_tag[e]         = '0;
      o_ent_tag[e].vld     = entry_vld_r[e];
      o_ent_tag[e].trk_vld = !entry_r[e].is_new;
      o_ent_tag[e].trk     = entry_r[e].trk;
      o_ent_tag[e].line    = rd_addr_r[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic head_new;
  logic iss_here;
  logic port_nxt;

  // The event of the next lookup entry differs from this one's
  assign head_new = leave || !vld_r;
  assign iss_here = iss_ok && (iss_reg == head_nxt);

  // An entry that moves up without current reads takes the port at once
  assign port_nxt = head_new ? ((skid_vld || i_take) && !iss_here) : port_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_vld_r <= '0;
      head_r      <= 1'b0;
      port_r      <= 1'b0;
      rd_ent_r    <= 1'b1;
      cur_trk_r   <= 1'b0;
      cur_cmp_r   <= 1'b0;
      cur_sf_r    <= 1'b0;
      ent_cap_r   <= 1'b0;
      cur_hent_r  <= 1'b0;
      want_hent_r <= 1'b0;
    end else begin
      head_r   <= head_nxt;
      port_r   <= port_nxt;
      rd_ent_r <= port_nxt ? head_nxt : !head_nxt;
      if (leave) begin
        entry_vld_r[head_r] <= 1'b0;
      end
      if (i_take) begin
        entry_vld_r[tgt] <= 1'b1;
      end

      cur_trk_r  <= iss_here && o_trk_rd_vld && !rd_hent;
      cur_cmp_r  <= iss_here && o_cmp_vld;
      cur_sf_r   <= iss_here && o_sf_rd_vld && i_sf_rd_rdy;
      cur_hent_r <= iss_here && rd_hent;

      if (head_new) begin
        ent_cap_r   <= 1'b0;
        want_hent_r <= 1'b0;
      end else begin
        if (cur_trk_r) begin
          ent_cap_r <= 1'b1;
        end
        if (cmp_cur) begin
          want_hent_r <= hent_need;
        end
      end
    end
  end

  // Wide registers load from flops only
  always_ff @(posedge i_clk) begin
    if (i_take) begin
      entry_r[tgt]   <= i_cand;
      rd_addr_r[tgt] <= i_cand.evt.addr;
    end
    if (cur_trk_r && !lkp.is_new) begin
      rd_addr_r[head_r] <= i_trk_rd_ent.addr;
    end
    if (cur_trk_r) begin
      ent_r <= i_trk_rd_ent;
    end
    if (cmp_cur) begin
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
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_ready);

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold |=> vld_r && $stable(head_r) && $stable(lkp));

  // The skid entry is full only behind a lookup entry
  a_skid_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_vld |-> vld_r);

  // An entry never overtakes the one ahead of it
  a_skid_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_vld && !leave |=> skid_vld && $stable(skid));

  // An event leaves lookup only with current reads and no older match
  a_adv_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv |-> fresh && !(|older_hit) && !rel_hit && !i_tbl_re);

  // An event of a tracker that select has given to a new event never runs
  a_realloc_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vld_r && internal && realloc |-> !o_adv);

  a_drop_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> !lkp.is_new && internal);

  a_stale_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) to_stale |-> timeout);

  // Only a resend of an outbound tracker is moved, and it is never replayed
  a_moved_resend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vld_r && moved |-> wake_req && lkp.resend && (lkp.kind == KIND_OTRK) && !replay);

  a_port_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_r |-> vld_r);

  // The address copies stand for the line and the skid event's address
  a_rd_addr_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vld_r && addr_ok |-> rd_addr_r[head_r] == line_reg);

  a_rd_addr_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_vld |-> rd_addr_r[!head_r] == skid.evt.addr);

  a_rd_ent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_ent_r == (port_r ? head_r : !head_r));

  // A timeout read of a lookup register names the tracker of the entry read
  a_rd_to_trk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trk_rd_to |-> o_trk_rd_vld && (o_trk_rd_to_trk == o_trk_rd_trk));

  a_rd_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_otrk_rd_vld == (o_trk_rd_vld && trk_in_otrk(o_trk_rd_trk))) &&
    (o_itrk_rd_vld == (o_trk_rd_vld && trk_in_itrk(o_trk_rd_trk))));

  a_rd_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_otrk_rd_offer || o_itrk_rd_offer) |-> o_trk_rd_vld && !o_trk_rd_to &&
                                             !(o_otrk_rd_offer && o_itrk_rd_offer));

  a_cur_trk_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_trk_r |-> vld_r);

  // A pending way always belongs to a request still at work
  a_pend_owner_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && snp_pend |-> (i_trk_state[way_owner] != ST_IDLE) && hent_ok);

  // No new event, and no woken snoop, is keyed on a holder whose wake is
  // pending, and no request of such a line is completed for peer loss. An
  // undefined opcode may be, because it runs as an invalid row.
  a_no_key_on_woke :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && holder_woke && (lkp.is_new || snoop_kind) && !(snoop_kind && (woke_past || claim)) &&
      !err_new |->
      (hw != HW_NONE) && ((hw != HW_PLOST) || snoop_kind));

  // A woken request keeps its own line and parks again on a pending way's
  // owner, never keyed on the owner
  logic woken_req;
  logic pend_seen;

  assign woken_req = wake_snp && !kind_is_snoop(lkp.kind);
  assign pend_seen = cur_sf_r && i_sf_hit && i_sf_hit_ent.pend;

  a_wake_req_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && woken_req |-> !snp_pend && (key_state == own_state) &&
                           (!pend_seen || ((hw == HW_PARK) && (hw_on == way_owner))));

  // A local snoop while the peer is absent gets the peer-lost completion of
  // an exclusive line, which sends nothing on the link, keeps no tracker
  // and writes no way
  a_absent_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && absent_snp |-> (hw == HW_PLOST) && o_out.sf_vld && !o_out.sf_hit &&
                            (o_out.sf_hit_ent.st == FST_E));

  // A snoop of a pending way is keyed on the way's owner, never completed
  // for peer loss or an absent peer
  a_pend_not_plost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && pend_key |-> (hw != HW_PLOST) && !absent_snp && (fst == i_sf_hit_ent.st));

  // An undefined opcode reaches the table or the peer-lost completion only
  a_err_new_hw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && err_new |-> (hw == HW_NONE) || (hw == HW_PLOST));

  // A snoop keyed past a woken request reads state 0 and an invalid line,
  // and is never parked on that request
  a_woke_past_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && holder_woke && woke_past |->
      (hw != HW_PARK) && (hw != HW_WAIT) && (key_state == ST_IDLE) && (fst == FST_I) &&
      agent && (trk_kind(holder) == KIND_ITRK));

  // A snoop that claims the lock is keyed on state 0 as on a free line, and
  // only from a request's lock handoff
  a_claim_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && claim_key |->
      (key_state == ST_IDLE) && holder_vld && !snp_pend && !kind_is_snoop(trk_kind(holder)) && !o_out.holder_vld);

  // A snoop is never parked until a request's lock handoff is taken
  a_no_run_park_on_handoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adv && (hw == HW_PARK) && hw_run |-> !(cmp_handoff && !kind_is_snoop(trk_kind(hw_on)) &&
                                            (holder_state == ST_IDLE)));
`endif

endmodule
