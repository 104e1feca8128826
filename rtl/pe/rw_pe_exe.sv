// =============================================================================
// rw_pe_exe.sv
// Engine table read and execute stages
// =============================================================================

module rw_pe_exe
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_pe_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Lookup and table
  input logic                   i_adv,
  input rw_pe_lkp_t             i_lkp,
  input logic       [TBL_W-1:0] i_tbl_rdata,

  // Interlock views
  output rw_pe_tag_t o_tread_tag,
  output rw_pe_tag_t o_exec_tag,

  // Commit and its trace fields
  output logic       o_cmt_vld,
`ifdef RW_TRACE
  output rw_pe_trc_t o_cmt_trc,
`endif
  output rw_pe_cmt_t o_cmt
);

  // ---------------------------------------------------------------------------
  // Table read and execute registers
  // ---------------------------------------------------------------------------

  logic       tread_vld_r;
  rw_pe_lkp_t tread_r;
  logic       exec_vld_r;
  rw_pe_lkp_t exec_r;
  rw_tent_t   tent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tread_vld_r <= 1'b0;
      exec_vld_r  <= 1'b0;
    end else begin
      tread_vld_r <= i_adv;
      exec_vld_r  <= tread_vld_r;
    end
  end

  logic row_undef;
  logic row_undef_r;

  always_ff @(posedge i_clk) begin
    tread_r     <= i_lkp;
    exec_r      <= tread_r;
    tent_r      <= rw_tent_t'(i_tbl_rdata);
    row_undef_r <= row_undef;
  end

  assign o_tread_tag.vld        = tread_vld_r;
  assign o_tread_tag.trk_vld    = 1'b1;
  assign o_tread_tag.trk        = tread_r.trk;
  assign o_tread_tag.line       = tread_r.line;
  assign o_tread_tag.agent      = tread_r.agent;
  assign o_tread_tag.holder_vld = tread_r.holder_vld;
  assign o_tread_tag.holder     = tread_r.holder;

  assign o_exec_tag.vld         = exec_vld_r;
  assign o_exec_tag.trk_vld     = 1'b1;
  assign o_exec_tag.trk         = exec_r.trk;
  assign o_exec_tag.line        = exec_r.line;
  assign o_exec_tag.agent       = exec_r.agent;
  assign o_exec_tag.holder_vld  = exec_r.holder_vld;
  assign o_exec_tag.holder      = exec_r.holder;

  // ---------------------------------------------------------------------------
  // Rows undefined for their event
  // ---------------------------------------------------------------------------

  // A valid row that the load rule admits can still use a field that the
  // event does not support. Such a row is executed as an invalid one. The
  // check is made in the table read cycle, from the event register and the
  // table data, so execute sees it as one flop.
  /* verilator lint_off UNUSEDSIGNAL */
  rw_tent_t tbl_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     own_holder;
  logic     hold_itrk;
  logic     hold_grant;
  logic     snp_src;
  logic     rsp_src;
  logic     vslot_msg;
  logic     req_msg;
  logic     lnk_snp_msg;
  logic     err_evt;
  logic     lnk_misfit;

  assign tbl_row    = rw_tent_t'(i_tbl_rdata);
  assign own_holder = tread_r.holder_vld && (tread_r.holder != tread_r.trk);

  // Under t_hold the messages read the holder's slots when its entry was read
  assign hold_itrk = (tread_r.holder_vld && tread_r.hent_vld) ?
                     (trk_kind(tread_r.holder) == KIND_ITRK) : (tread_r.kind == KIND_ITRK);
  assign hold_grant = tread_r.holder_vld && tread_r.hent_vld &&
                      (trk_kind(tread_r.holder) == KIND_ITRK);

  // Classes by the queues select checked, as in the admission rule
  assign snp_src = (tread_r.src == SRC_FAB_SNP) || (tread_r.src == SRC_LNK_SNP) ||
                   ((tread_r.src == SRC_WAKE_SNP) && kind_is_snoop(tread_r.kind));
  assign rsp_src = !((tread_r.src == SRC_FAB_REQ) || (tread_r.src == SRC_LNK_REQ) ||
                     (tread_r.src == SRC_WAKE_REQ) || (tread_r.src == SRC_FAB_SNP) ||
                     (tread_r.src == SRC_LNK_SNP) || (tread_r.src == SRC_WAKE_SNP));

  assign vslot_msg   = msg_reads_vslot(tbl_row.msg0) || msg_reads_vslot(tbl_row.msg1);
  assign req_msg     = (tbl_row.msg0.dst == OQ_FAB_REQ) || (tbl_row.msg0.dst == OQ_LNK_REQ) ||
                       (tbl_row.msg1.dst == OQ_FAB_REQ) || (tbl_row.msg1.dst == OQ_LNK_REQ);
  assign lnk_snp_msg = (tbl_row.msg0.dst == OQ_LNK_SNP) || (tbl_row.msg1.dst == OQ_LNK_SNP);

  // Every row is undefined for a new event with an undefined opcode, whose
  // key may name a holder's row, and for a link header that takes the
  // agent-side error code, whose rows serve the local fabric's error answers
  assign err_evt    = tread_r.is_new && code_is_err(tread_r.evt.code);
  assign lnk_misfit = ((tread_r.src == SRC_LNK_RSP) || (tread_r.src == SRC_LNK_DAT)) &&
                      (tread_r.evt.code == EV_A_F_ERR);

  // A fabric or link answer whose ID is beyond the last tracker is read at
  // a truncated ID, which can be a live tracker, so it changes nothing
  logic no_trk;

  assign no_trk = !tread_r.is_new && !tread_r.evt.trk_vld;

  assign row_undef =
      err_evt || lnk_misfit || no_trk ||
      (tbl_row.t_wait && !(own_holder && !kind_is_snoop(tread_r.kind))) ||
      (tbl_row.t_park && !(own_holder && (tread_r.kind != KIND_OTRK))) ||
      ((tbl_row.sf_op == SF_ALLOC) &&
       !(tread_r.sf_vld && code_allocates(tread_r.evt.code) &&
         (tread_r.sf_hit || tread_r.sf_alloc_ok))) ||
      ((tbl_row.sf_op >= SF_SET_I) && !tread_r.is_new && !kind_is_agent(tread_r.kind)) ||
      ((tbl_row.sf_op == SF_VICDONE) && !tread_r.is_new && (tread_r.kind != KIND_ITRK)) ||
      ((tbl_row.sf_op == SF_SET_TRK) &&
       !(tbl_row.t_hold ? hold_grant : (!tread_r.is_new && (tread_r.kind == KIND_ITRK)))) ||
      (vslot_msg && !(tbl_row.t_hold ? hold_itrk : (tread_r.kind == KIND_ITRK))) ||
      (req_msg && (snp_src || rsp_src)) ||
      (lnk_snp_msg && rsp_src);

  // ---------------------------------------------------------------------------
  // Row and event classification
  // ---------------------------------------------------------------------------

  rw_pe_lkp_t ev;
  rw_tent_t   tent;
  logic       row_ok;
  logic       bad_row;
  logic       err_cpl;
  logic       hw_park;
  logic       hw_resend;
  logic       hw_wait;
  logic       itrk_new;
  logic       snoop_src;
  logic       src_fab;
  logic       src_lnk;

  assign ev = exec_r;
  assign tent = tent_r;

`ifndef RW_TRACE
  // Only the trace reads the reserved bits
  logic unused_rsvd;
  assign unused_rsvd = ^tent.rsvd;
`endif

  assign row_ok = exec_vld_r && (ev.hw == HW_NONE) && tent.vld && !row_undef_r;
  assign bad_row = exec_vld_r && (ev.hw == HW_NONE) && (!tent.vld || row_undef_r);
  assign hw_park = exec_vld_r && (ev.hw == HW_PARK);
  assign hw_resend = exec_vld_r && (ev.hw == HW_RESEND);
  assign hw_wait = exec_vld_r && (ev.hw == HW_WAIT);
  assign err_cpl = exec_vld_r && ((ev.hw == HW_PLOST) || (bad_row && ev.is_new));
  assign itrk_new = ev.is_new && (ev.kind == KIND_ITRK);
  assign snoop_src = (ev.src == SRC_FAB_SNP) || (ev.src == SRC_LNK_SNP) || (ev.src == SRC_WAKE_SNP);
  assign src_fab = (ev.src == SRC_FAB_RSP) || (ev.src == SRC_FAB_DAT);
  assign src_lnk = (ev.src == SRC_LNK_RSP) || (ev.src == SRC_LNK_DAT);

  // An inbound request tracker snoops the peer only with its back-invalidation.
  // The answer comes from a peer snoop entry, which must not replace the
  // requester as the tracker's peer.
  logic binv_rsp;
  logic lnk_peer;
  logic lnk_wrgo;

  assign binv_rsp = (ev.kind == KIND_ITRK) &&
                    ((ev.evt.code == EV_A_L_SNPRSP) || (ev.evt.code == EV_A_L_SNPRSPDATA));
  assign lnk_peer = src_lnk && !binv_rsp;

  // The slot field of a data header names the receiver's slot, so only a
  // WrGo gives the peer's tracker and slot for the answer
  assign lnk_wrgo = (ev.src == SRC_LNK_RSP) && (ev.evt.code == EV_H_L_WRGO);

  // ---------------------------------------------------------------------------
  // Tracker view
  // ---------------------------------------------------------------------------

  // A new event is its own entry. Its slots are the preallocated ones.
  rw_trk_ent_t               ent_eff;
  rw_node_t                  home_node;
  rw_fid_t                   home_id;
  logic        [ LTRK_W-1:0] peer_trk;
  logic        [LSLOT_W-1:0] peer_slot;
  logic        [ LTRK_W-1:0] own_ltrk;
  logic                      hold_lnk;
  rw_addr_t                  lnk_line;

  always_comb begin
    if (ev.is_new) begin
      ent_eff           = '0;
      ent_eff.addr      = ev.line;
      ent_eff.code      = ev.evt.code;
      ent_eff.req_node  = ev.evt.node;
      ent_eff.req_id    = ev.evt.id;
      ent_eff.aux_node  = ev.evt.aux_node;
      ent_eff.aux_id    = ev.evt.aux_id;
      ent_eff.peer_trk  = ev.evt.peer_trk;
      ent_eff.peer_slot = ev.evt.peer_slot;
      ent_eff.slot      = ev.slot0;
      ent_eff.vslot     = itrk_new ? ev.slot1 : NO_SLOT;
      ent_eff.cst       = ev.evt.cst;
      ent_eff.dirty     = ev.evt.dirty;
      ent_eff.poison    = ev.evt.poison;
      ent_eff.nh        = ev.evt.nh;
      ent_eff.fwd       = ev.evt.fwd;
    end else begin
      ent_eff = ev.ent;
    end
  end

  // Under t_hold the messages come from the holder's tracker, entry and
  // slots. Requester IDs and link destinations still come from the event.
  logic     hold_msg;
  rw_trk_t  msg_trk;
  rw_cst_e  msg_cst;
  logic     msg_dirty;
  logic     msg_poison;
  logic     msg_vpoison;
  rw_node_t msg_aux_node;
  rw_fid_t  msg_aux_id;
  rw_slot_t msg_slot;
  rw_slot_t msg_vslot;

  assign hold_msg = row_ok && tent.t_hold && ev.holder_vld && ev.hent_vld;

  always_comb begin
    if (hold_msg) begin
      msg_trk      = ev.holder;
      msg_cst      = ev.hent.cst;
      msg_dirty    = ev.hent.dirty;
      msg_poison   = ev.hent.poison;
      msg_vpoison  = ev.hent.vpoison;
      msg_aux_node = ev.hent.aux_node;
      msg_aux_id   = ev.hent.aux_id;
      msg_slot     = ev.hent.slot;
      msg_vslot    = ev.hent.vslot;
    end else begin
      msg_trk      = ev.trk;
      msg_cst      = ent_eff.cst;
      msg_dirty    = ent_eff.dirty;
      msg_poison   = ent_eff.poison;
      msg_vpoison  = ent_eff.vpoison;
      msg_aux_node = ent_eff.aux_node;
      msg_aux_id   = ent_eff.aux_id;
      msg_slot     = ent_eff.slot;
      msg_vslot    = ent_eff.vslot;
    end
  end

  // Fabric responses name the home and its DBID, and a link WrGo the peer
  // tracker and slot. Otherwise the stored values are used. A local snoop
  // under t_hold sends its link messages for the holder, to the holder's
  // peer and with the holder's line.
  assign hold_lnk  = hold_msg && ev.agent;
  assign home_node = src_fab ? ev.evt.node : msg_aux_node;
  assign home_id   = src_fab ? ev.evt.aux_id : msg_aux_id;
  assign peer_trk  = lnk_wrgo ? ev.evt.peer_trk : (hold_lnk ? ev.hent.peer_trk : ent_eff.peer_trk);
  assign peer_slot = lnk_wrgo ? ev.evt.peer_slot : (hold_lnk ? ev.hent.peer_slot : ent_eff.peer_slot);
  assign lnk_line  = hold_lnk ? ev.hent.addr : ev.line;
  assign own_ltrk  = LTRK_W'(ev.trk);

  // ---------------------------------------------------------------------------
  // Filter update
  // ---------------------------------------------------------------------------

  rw_tag_t                 line_tag;
  rw_set_t                 line_set;
  logic      [OWNER_W-1:0] owner;
  logic                    sf_hit;
  logic                    alloc_hit;
  logic                    alloc_new;
  logic                    victim;
  rw_tag_t                 vtag_cur;
  rw_way_t                 rec_way;
  logic                    sf_wr;
  rw_way_t                 sf_way;
  rw_sfway_t               sf_new;
  rw_sfop_e                sf_op;
  logic                    plost_hit;
  logic                    hold_set;

  // SET_EV and SET_TRK record the state that a shared grant to the peer
  // carries
  logic                    grant0;
  logic                    grant1;
  rw_cst_e                 set_cst;

  assign line_tag  = addr_tag(ev.line);
  assign line_set  = addr_set(ev.line);
  assign owner     = OWNER_W'(ev.trk - rw_trk_t'(ITRK_BASE));
  assign sf_hit    = ev.sf_vld && ev.sf_hit;
  assign sf_op     = row_ok ? tent.sf_op : SF_NONE;
  assign alloc_hit = (sf_op == SF_ALLOC) && sf_hit;
  assign alloc_new = (sf_op == SF_ALLOC) && ev.sf_vld && !ev.sf_hit && ev.sf_alloc_ok;
  assign victim    = alloc_new && ev.sf_alloc_vic;
  assign vtag_cur  = victim ? ev.sf_alloc_ent.tag : ent_eff.vtag;
  assign hold_set  = hold_msg && (sf_op == SF_SET_TRK);

  // The home records the bridge invalid after a snoop's peer-lost
  // completion, so the way that the snoop hits is written invalid, as the
  // peer-lost rows of SO_SNP do. A pending way stays with its owner.
  assign plost_hit = exec_vld_r && (ev.hw == HW_PLOST) && (ev.src == SRC_FAB_SNP) && sf_hit &&
                     !ev.sf_hit_ent.pend && (ev.sf_hit_ent.st != FST_I);

  always_comb begin
    if (alloc_new) begin
      rec_way = ev.sf_alloc_way;
    end else if (sf_hit) begin
      rec_way = ev.sf_hit_way;
    end else begin
      rec_way = ent_eff.way;
    end
  end

  always_comb begin
    sf_wr        = 1'b0;
    sf_way       = sf_hit ? ev.sf_hit_way : ent_eff.way;
    sf_new       = '0;
    sf_new.tag   = line_tag;
    sf_new.pin   = tent.sf_pin;
    sf_new.owner = owner;
    case (sf_op)
      SF_ALLOC: begin
        sf_new.pin = 1'b1;
        if (alloc_hit) begin
          sf_wr      = 1'b1;
          sf_new     = ev.sf_hit_ent;
          sf_new.pin = 1'b1;
        end else if (alloc_new) begin
          sf_wr  = 1'b1;
          sf_way = ev.sf_alloc_way;
          if (victim) begin
            sf_new.tag  = ev.sf_alloc_ent.tag;
            sf_new.st   = ev.sf_alloc_ent.st;
            sf_new.pend = 1'b1;
          end else begin
            sf_new.st = FST_I;
          end
        end
      end
      SF_SET_I: begin
        sf_wr     = sf_hit || !ev.is_new;
        sf_new.st = FST_I;
      end
      SF_SET_S: begin
        sf_wr     = sf_hit || !ev.is_new;
        sf_new.st = FST_S;
      end
      SF_SET_O: begin
        sf_wr     = sf_hit || !ev.is_new;
        sf_new.st = FST_O;
      end
      SF_SET_E: begin
        sf_wr     = sf_hit || !ev.is_new;
        sf_new.st = FST_E;
      end
      SF_SET_EV, SF_SET_TRK: begin
        sf_wr     = sf_hit || !ev.is_new;
        sf_new.st = cst_to_fst(set_cst);
        // A snoop of a victim grants its holder's line over the pending way
        if (hold_set) begin
          sf_wr        = 1'b1;
          sf_way       = ev.hent.way;
          sf_new.tag   = addr_tag(ev.hent.addr);
          sf_new.owner = OWNER_W'(ev.holder - rw_trk_t'(ITRK_BASE));
        end
      end
      SF_VICDONE: begin
        sf_wr      = !ev.is_new;
        sf_way     = ent_eff.way;
        sf_new.st  = FST_I;
        sf_new.pin = 1'b1;
      end
      default: begin
        sf_wr = 1'b0;
      end
    endcase
    if (plost_hit) begin
      sf_wr     = 1'b1;
      sf_new    = ev.sf_hit_ent;
      sf_new.st = FST_I;
    end
  end

`ifdef RW_TRACE
  // The old value of the written way is known only for a way this event read
  rw_sfway_t sf_old;
  logic      sf_old_vld;
  logic      hold_old;

  assign hold_old = sf_hit && (ev.sf_hit_way == ev.hent.way);

  always_comb begin
    sf_old = sf_hit ? ev.sf_hit_ent : '0;
    if (alloc_new) begin
      sf_old = ev.sf_alloc_ent;
    end else if (hold_set) begin
      sf_old = hold_old ? ev.sf_hit_ent : '0;
    end else if (sf_op == SF_VICDONE) begin
      sf_old = '0;
    end
    sf_old_vld = sf_hit || ((sf_op == SF_ALLOC) && alloc_new);
    if ((sf_op == SF_VICDONE) || (hold_set && !hold_old)) begin
      sf_old_vld = 1'b0;
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Messages from the row
  // ---------------------------------------------------------------------------

  rw_tmsg_t [1:0] tmsg;
  logic     [1:0] msg_vld;
  rw_omsg_t [1:0] msg;
  logic     [1:0] rd_slot;
  logic     [1:0] rd_vslot;
  logic     [1:0] rd_frees;
  logic           no_grant;

  assign tmsg[0] = tent.msg0;
  assign tmsg[1] = tent.msg1;

  rw_pe_msg u_msg (
    .i_row_ok    (row_ok),
    .i_tmsg      (tmsg),
    .i_trk       (msg_trk),
    .i_line      (ev.line),
    .i_lnk_line  (lnk_line),
    .i_evt_cst   (ev.evt.cst),
    .i_evt_dirty (ev.evt.dirty),
    .i_evt_poison(ev.evt.poison),
    .i_cst       (msg_cst),
    .i_dirty     (msg_dirty),
    .i_poison    (msg_poison),
    .i_vpoison   (msg_vpoison),
    .i_req_node  (ent_eff.req_node),
    .i_req_id    (ent_eff.req_id),
    .i_aux_node  (msg_aux_node),
    .i_aux_id    (msg_aux_id),
    .i_slot      (msg_slot),
    .i_vslot     (msg_vslot),
    .i_vtag      ((hold_msg && !victim) ? ev.hent.vtag : vtag_cur),
    .i_home_node (home_node),
    .i_home_id   (home_id),
    .i_peer_trk  (peer_trk),
    .i_peer_slot (peer_slot),
    .o_vld       (msg_vld),
    .o_msg       (msg),
    .o_rd_slot   (rd_slot),
    .o_rd_vslot  (rd_vslot),
    .o_rd_frees  (rd_frees),
    .o_no_grant  (no_grant)
  );

  assign grant0 = (tent.msg0.dst == OQ_LNK_DAT) && (tent.msg0.var_ == 2'd2);
  assign grant1 = (tent.msg1.dst == OQ_LNK_DAT) && (tent.msg1.var_ == 2'd2);
  assign set_cst = grant0 ? msg[0].cst :
                  (grant1 ? msg[1].cst :
                   ((tent.sf_op == SF_SET_TRK) ? msg_cst : ev.evt.cst));

  // ---------------------------------------------------------------------------
  // Error completion
  // ---------------------------------------------------------------------------

  // Built for a new event that found no valid row, and for new local
  // requests and snoops once the peer is lost. Its data names no slot,
  // because the reserved slot is never written and could not be read.
  rw_omsg_t err_msg;
  logic     err_owned;
  logic     err_read;

  // Only a read or an upgrade is answered with data and a CompAck. A
  // WriteBack ends with ErrRsp and an Evict with Comp, and neither keeps
  // its tracker.
  assign err_read = (ev.evt.code == EV_H_F_RDS) || (ev.evt.code == EV_H_F_RDU) ||
                    (ev.evt.code == EV_H_F_CLU);

  // An invalid row answers from a filter hit, and a peer-lost completion
  // from the state that lookup keyed its snoop on
  assign err_owned = (sf_hit || (ev.hw == HW_PLOST)) &&
                     ((ev.sf_hit_ent.st == FST_O) || (ev.sf_hit_ent.st == FST_E));

  always_comb begin
    err_msg        = '0;
    err_msg.addr   = ev.line;
    err_msg.cst    = CST_I;
    err_msg.poison = 1'b1;
    case (ev.src)
      SRC_FAB_REQ: begin
        err_msg.tgt  = ev.evt.node;
        err_msg.id   = ev.evt.id;
        err_msg.dbid = bridge_id(ev.slot0, ev.trk);
        if (err_read) begin
          err_msg.dst     = OQ_FAB_DAT;
          err_msg.op      = OP_COMP_DATA;
          err_msg.lslot   = NO_SLOT;
          err_msg.dat_vld = 1'b1;
        end else if (ev.evt.code == EV_H_F_EVICT) begin
          err_msg.dst    = OQ_FAB_RSP;
          err_msg.op     = OP_COMP;
          err_msg.poison = 1'b0;
        end else begin
          err_msg.dst = OQ_FAB_RSP;
          err_msg.op  = OP_ERR_RSP;
        end
      end
      SRC_LNK_REQ: begin
        err_msg.dst     = OQ_LNK_DAT;
        err_msg.op      = OP_COMP_DATA;
        err_msg.dst_trk = ev.evt.peer_trk;
        err_msg.rslot   = ev.evt.peer_slot;
        err_msg.lslot   = NO_SLOT;
        err_msg.dat_vld = 1'b1;
      end
      SRC_FAB_SNP: begin
        err_msg.tgt = ev.evt.node;
        err_msg.id  = ev.evt.id;
        if (err_owned) begin
          err_msg.dst     = OQ_FAB_DAT;
          err_msg.op      = OP_SNP_RSP_DATA;
          err_msg.dirty   = 1'b1;
          err_msg.lslot   = NO_SLOT;
          err_msg.dat_vld = 1'b1;
        end else begin
          err_msg.dst    = OQ_FAB_RSP;
          err_msg.op     = OP_SNP_RSP;
          err_msg.poison = 1'b0;
        end
      end
      default: begin
        err_msg.dst     = OQ_LNK_RSP;
        err_msg.op      = OP_SNP_RSP;
        err_msg.dst_trk = ev.evt.peer_trk;
        err_msg.poison  = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Tracker and slot actions
  // ---------------------------------------------------------------------------

  logic t_alloc;
  logic t_free;
  logic t_wait;
  logic t_park;
  logic keep_trk;
  logic keep_slot0;
  logic keep_slot1;
  logic free0;
  logic free1;
  logic hold_vfree;
  logic hold_sfree;
  logic own_slot_none;

  assign t_alloc = row_ok && tent.t_alloc;
  assign t_free  = row_ok && tent.t_free;
  assign t_wait  = row_ok && tent.t_wait;
  assign t_park  = row_ok && tent.t_park;

  // A snoop woken from a victim owner that finds its line free and is kept
  // takes the lock, so later events of the line find it
  logic wake_lock;

  assign wake_lock = t_alloc && !t_free && !t_park && !ev.is_new && ev.replay &&
                     kind_is_snoop(ev.kind) && !ev.holder_vld;

  // A snoop answered from the holder's victim slot takes the victim data, so
  // its row gives that slot back after the read. The holder's later rows
  // cannot free it, because the answer can wait in the fabric data queue.
  assign hold_vfree = hold_msg && (tent.slot_op == SLOT_VFREE) && (ev.hent.vslot != NO_SLOT);

  // Under t_hold SLOT_VFREE names the holder's slot, so the event's own slot
  // is returned as for a row without a slot action
  assign own_slot_none = (tent.slot_op == SLOT_NONE) ||
                         (tent.t_hold && (tent.slot_op == SLOT_VFREE));

  // A request that waits, parks or resends keeps both of its slots, because
  // its replay needs no new slot and may still take a victim. A tracker armed
  // for fast release sees no further transition, so its victim slot is
  // returned by the arming row.
  always_comb begin
    keep_trk   = 1'b0;
    keep_slot0 = 1'b0;
    keep_slot1 = 1'b0;
    free0      = 1'b0;
    free1      = 1'b0;
    if (ev.is_new) begin
      keep_trk = ((t_alloc || t_wait || t_park) && !t_free) || hw_park || hw_resend || hw_wait ||
                 (err_cpl && (ev.src == SRC_FAB_REQ) && err_read);
      keep_slot0 = keep_trk && (row_ok ? ((tent.slot_op == SLOT_KEEP) || t_wait || t_park) :
                                         (hw_park || hw_resend || hw_wait));
      keep_slot1 = itrk_new && keep_trk &&
                   (victim || t_wait || t_park || hw_park || hw_resend || hw_wait);
      free0 = exec_vld_r && !keep_slot0;
      free1 = exec_vld_r && itrk_new && !keep_slot1;
    end else begin
      free0 = row_ok && (ent_eff.slot != NO_SLOT) &&
              ((tent.slot_op == SLOT_FREE) ||
               (ev.replay && own_slot_none && !t_wait && !t_park));
      free1 = row_ok && (ent_eff.vslot != NO_SLOT) && !victim &&
              (((tent.slot_op == SLOT_VFREE) && !hold_msg) || t_free ||
               (tent.frel == FREL_ON_ACK) || (tent.frel == FREL_ON_TX) ||
               (ev.replay && !t_wait && !t_park));
    end
  end

  // ---------------------------------------------------------------------------
  // Message list
  // ---------------------------------------------------------------------------

  // A slot freed by this transition while one of its messages still reads it
  // is freed by that read instead. Messages under t_hold read the holder's
  // slots, never the event's own.
  logic     [1:0] push;
  logic     [1:0] park_msg;
  logic     [1:0] lnk_msg;
  rw_omsg_t [1:0] out_msg;
  logic           on_tx;
  logic           ack_tx;
  logic           carrier_vld;
  logic           carrier;
  logic           defer0;
  logic           defer1;
  logic           defer_hold;
  logic           read_free;
  rw_omsg_t       bi_msg;

  assign on_tx  = row_ok && (tent.frel == FREL_ON_TX);
  assign ack_tx = row_ok && (tent.frel == FREL_ACK_TX);

  always_comb begin
    out_msg = msg;
    push    = msg_vld;
    if (err_cpl) begin
      out_msg[0] = err_msg;
      out_msg[1] = '0;
      push       = 2'b01;
    end

    for (int i = 0; i < 2; i++) begin
      park_msg[i] = on_tx && msg_vld[i] && (tmsg[i].dst == OQ_FAB_RSP) && (tmsg[i].var_ == 2'd2);
      lnk_msg[i]  = msg_vld[i] && (tmsg[i].dst >= OQ_LNK_REQ);
      if (park_msg[i]) begin
        push[i] = 1'b0;
      end
    end

    // Release after the data when the row sends data, else after its link
    // message. FREL_ACK_TX sends the home's CompAck from the stored home
    // fields and keeps the tracker, and a grant turned into ErrRsp has none.
    carrier_vld = (on_tx || (ack_tx && !no_grant)) && (|lnk_msg);
    if (lnk_msg[1] && (tmsg[1].dst == OQ_LNK_DAT)) begin
      carrier = 1'b1;
    end else if (lnk_msg[0]) begin
      carrier = 1'b0;
    end else begin
      carrier = 1'b1;
    end
    if (carrier_vld) begin
      out_msg[carrier].rel_vld   = 1'b1;
      out_msg[carrier].rel_keep  = ack_tx;
      out_msg[carrier].rel_trk   = ev.trk;
      out_msg[carrier].park_vld  = ack_tx || (|park_msg);
      out_msg[carrier].park_node = ack_tx ? home_node : (park_msg[0] ? msg[0].tgt : msg[1].tgt);
      out_msg[carrier].park_id   = ack_tx ? home_id : (park_msg[0] ? msg[0].id : msg[1].id);
    end

    defer0     = 1'b0;
    defer1     = 1'b0;
    defer_hold = 1'b0;
    read_free  = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (push[i] && hold_vfree && rd_vslot[i]) begin
        out_msg[i].free_after = 1'b1;
        defer_hold            = 1'b1;
      end
      if (push[i] && !hold_msg && !err_cpl) begin
        if (rd_slot[i] && (free0 || rd_frees[i])) begin
          out_msg[i].free_after = 1'b1;
          defer0                = 1'b1;
          read_free             = 1'b1;
        end
        if (rd_vslot[i] && free1) begin
          out_msg[i].free_after = 1'b1;
          defer1                = 1'b1;
        end
      end
    end
  end

  // A holder's slot that a link message of the row frees after its read is
  // taken out of the holder's entry
  assign hold_sfree = hold_msg && (|(push & rd_slot & rd_frees));

  always_comb begin
    bi_msg         = '0;
    bi_msg.dst     = OQ_LNK_SNP;
    bi_msg.op      = OP_BACK_INV;
    bi_msg.addr    = {ev.sf_alloc_ent.tag, line_set};
    bi_msg.cst     = CST_I;
    bi_msg.src_trk = own_ltrk;
    bi_msg.rslot   = LSLOT_W'(ent_eff.vslot);
  end

  // ---------------------------------------------------------------------------
  // Commit record
  // ---------------------------------------------------------------------------

  assign o_cmt_vld = exec_vld_r;

  // A shared victim's mark ends with its back-invalidation answer, or with
  // the peer-lost event that lookup keyed as that answer
  logic vshared_end;

  assign vshared_end = row_ok && !ev.is_new && binv_rsp && ent_eff.vshared && !tent.t_free;

  // Poison of the victim data that the back-invalidation answer brought
  logic vpoison_set;

  assign vpoison_set = row_ok && !ev.is_new && binv_rsp && (ev.evt.code == EV_A_L_SNPRSPDATA) &&
                       ev.evt.poison && !tent.t_free;

  logic      hold_st;
  rw_state_t nxt_state;
  logic      park_any;
  logic      slot_gone;
  logic      vslot_gone;
  logic      hold_save;
  logic      moved;

  assign hold_st    = row_ok && tent.t_hold && ev.holder_vld;
  assign hold_save  = hold_msg && tent.save;
  assign nxt_state  = victim ? tent.nxt_vic : tent.nxt;
  assign park_any   = t_park || hw_park;
  assign slot_gone  = free0 || read_free;
  assign vslot_gone = free1;

  // An outbound tracker that its own row moves to another state, without a
  // resend of the row, has its pending resend marked as moved. The resend is
  // then keyed in state 0, because an outbound tracker with a resend pending
  // has no link request outstanding.
  assign moved = row_ok && !ev.is_new && (ev.kind == KIND_OTRK) && !tent.t_hold &&
                 !tent.t_free && !tent.resend &&
                 (nxt_state != rw_state_t'(ev.tidx[TIDX_W-1:ECODE_W]));

  always_comb begin
    o_cmt = '0;
    o_cmt.trk = ev.trk;
    o_cmt.line = ev.line;
    o_cmt.agent = ev.agent;
    o_cmt.trk_vld = 1'b1;

    // Messages
    o_cmt.m0_vld = push[0];
    o_cmt.m0 = out_msg[0];
    o_cmt.m1_vld = push[1];
    o_cmt.m1 = out_msg[1];
    o_cmt.bi_vld = victim;
    o_cmt.bi = bi_msg;

    // Tracker entry. A save under t_hold writes the holder's entry instead,
    // and the event's own entry is being freed.
    o_cmt.trk_wr = keep_trk ||
                   (row_ok && !ev.is_new &&
                    (tent.save || alloc_new || alloc_hit || slot_gone || vslot_gone ||
                     vshared_end || vpoison_set));
    o_cmt.wr_trk = ev.trk;
    o_cmt.ent = ent_eff;
    if (row_ok && !ev.is_new && tent.save) begin
      o_cmt.ent.cst    = ev.evt.cst;
      o_cmt.ent.dirty  = ev.evt.dirty;
      o_cmt.ent.poison = ev.evt.poison;
      o_cmt.ent.nh     = ev.evt.nh;
      o_cmt.ent.fwd    = ev.evt.fwd;
      if (src_fab) begin
        o_cmt.ent.aux_node = ev.evt.node;
        o_cmt.ent.aux_id   = ev.evt.aux_id;
      end
      // The local home's ErrRsp is saved as state I whatever its state field,
      // so that the saved grant is sent as the peer's ErrRsp
      if (ev.evt.code == EV_A_F_ERR) begin
        o_cmt.ent.cst = CST_I;
      end
      if (lnk_peer) begin
        o_cmt.ent.peer_trk  = ev.evt.peer_trk;
        o_cmt.ent.peer_slot = ev.evt.peer_slot;
      end
    end
    if (ev.is_new) begin
      o_cmt.ent.slot  = (keep_slot0 && !read_free) ? ev.slot0 : NO_SLOT;
      o_cmt.ent.vslot = keep_slot1 ? ev.slot1 : NO_SLOT;
    end else begin
      o_cmt.ent.slot  = slot_gone ? NO_SLOT : ent_eff.slot;
      o_cmt.ent.vslot = vslot_gone ? NO_SLOT : ent_eff.vslot;
    end
    o_cmt.ent.way  = rec_way;
    o_cmt.ent.vtag = vtag_cur;
    o_cmt.ent.vshared = victim ? (ev.sf_alloc_ent.st == FST_S) : (ent_eff.vshared && !vshared_end);
    o_cmt.ent.vpoison = !victim && (ent_eff.vpoison || vpoison_set);

    if (hold_save || hold_vfree || hold_sfree) begin
      o_cmt.trk_wr = 1'b1;
      o_cmt.wr_trk = ev.holder;
      o_cmt.ent    = ev.hent;
    end
    if (hold_vfree) begin
      o_cmt.ent.vslot = NO_SLOT;
    end
    if (hold_sfree) begin
      o_cmt.ent.slot = NO_SLOT;
    end
    if (hold_save) begin
      o_cmt.ent.code = ev.evt.code;
      if (ev.agent) begin
        o_cmt.ent.req_node = ent_eff.req_node;
        o_cmt.ent.req_id   = ent_eff.req_id;
        o_cmt.ent.aux_node = ent_eff.aux_node;
        o_cmt.ent.aux_id   = ent_eff.aux_id;
        o_cmt.ent.fwd      = ent_eff.fwd;
      end else begin
        o_cmt.ent.peer_trk  = ent_eff.peer_trk;
        o_cmt.ent.peer_slot = ent_eff.peer_slot;
      end
    end

    // Tracker state
    if (row_ok) begin
      o_cmt.st_vld = tent.t_hold ? ev.holder_vld : ((!ev.is_new && !tent.t_free) || keep_trk);
    end else begin
      o_cmt.st_vld = keep_trk;
    end
    o_cmt.st_trk = hold_st ? ev.holder : ev.trk;
    o_cmt.st_state = row_ok ? nxt_state : ST_IDLE;
    o_cmt.st_frel = row_ok ? ((tent.frel == FREL_ACK_TX) ? FREL_NONE : tent.frel) :
                             (err_cpl ? FREL_ON_ACK : FREL_NONE);
    o_cmt.arr_clr = src_lnk && ev.evt.trk_vld;
    o_cmt.trk_free = row_ok && !ev.is_new && tent.t_free;
    o_cmt.trk_ret = exec_vld_r && ev.is_new && !keep_trk;

    // Conflict unit
    o_cmt.cfl_ins = keep_trk;
    o_cmt.cfl_ins_holder = keep_trk && !ev.holder_vld && !t_wait && !hw_wait &&
                           !(park_any && snoop_src);
    o_cmt.cfl_wait = t_wait || hw_wait;
    o_cmt.cfl_park = park_any;
    o_cmt.cfl_park_line = hw_park ? ev.hw_line : (t_park && kind_is_snoop(ev.kind) && ev.holder_line);
    o_cmt.cfl_park_run = hw_park && ev.hw_run;
    o_cmt.cfl_lock = wake_lock;
    o_cmt.cfl_claim = ev.claim && (o_cmt.cfl_ins_holder || wake_lock);
    o_cmt.cfl_on = hw_park ? ev.hw_on : ev.holder;
    o_cmt.cfl_rel = o_cmt.trk_free;
    o_cmt.cfl_wkp = row_ok && (tent.wake || (tent.sf_op == SF_VICDONE));
    o_cmt.cfl_resend = (row_ok && tent.resend) || hw_resend;
    o_cmt.cfl_moved = moved;
    o_cmt.cfl_vld        = o_cmt.cfl_ins || o_cmt.cfl_lock || o_cmt.cfl_wait || o_cmt.cfl_park ||
                           o_cmt.cfl_rel || o_cmt.cfl_wkp || o_cmt.cfl_resend || o_cmt.cfl_moved;

    // Filter
    o_cmt.sf_wr = sf_wr;
    o_cmt.sf_way = sf_way;
    o_cmt.sf_new = sf_new;

    // Slots
    o_cmt.slot_free[0] = free0 && !defer0;
    o_cmt.slot_free_id[0] = ent_eff.slot;
    o_cmt.slot_free[1] = (free1 && !defer1) || (hold_vfree && !defer_hold);
    o_cmt.slot_free_id[1] = hold_vfree ? ev.hent.vslot : ent_eff.vslot;

    // Error log
    o_cmt.err_vld = bad_row || (row_ok && (tent.err != 4'd0));
    o_cmt.err_code = bad_row ? ERR_BAD_ROW : tent.err;

    o_cmt.tidx = ev.tidx;
    o_cmt.holder_vld = ev.holder_vld;
    o_cmt.holder = ev.holder;
  end

`ifdef RW_TRACE
  // ---------------------------------------------------------------------------
  // Trace record
  // ---------------------------------------------------------------------------

  assign o_cmt_trc.tent           = (ev.hw == HW_NONE) ? tent : '0;
  assign o_cmt_trc.sf_old         = sf_old;
  assign o_cmt_trc.sf_old_vld     = sf_old_vld;
  assign o_cmt_trc.slot_alloc     = keep_slot0;
  assign o_cmt_trc.slot           = ev.slot0;
  assign o_cmt_trc.slot_row_free  = !ev.is_new && free0;
  assign o_cmt_trc.slot_freed     = ent_eff.slot;
  assign o_cmt_trc.vslot_alloc    = keep_slot1;
  assign o_cmt_trc.vslot          = ev.slot1;
  assign o_cmt_trc.vslot_row_free = (!ev.is_new && free1) || hold_vfree;
  assign o_cmt_trc.vslot_freed    = hold_vfree ? ev.hent.vslot : ent_eff.vslot;
  assign o_cmt_trc.bad_row        = bad_row;
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [5:0] exec_case;
  assign exec_case = {row_ok, bad_row, hw_park, hw_resend, hw_wait, ev.hw == HW_PLOST};

  // Two messages of one transition never share a queue
  a_msg_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push[0] && push[1] |-> out_msg[0].dst != out_msg[1].dst);

  a_bi_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    victim |-> !(push[0] && (out_msg[0].dst == OQ_LNK_SNP)) &&
               !(push[1] && (out_msg[1].dst == OQ_LNK_SNP)));

  a_bi_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) victim |-> ent_eff.vslot != NO_SLOT);

  a_alloc_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_ok && (tent.sf_op == SF_ALLOC) |-> alloc_hit || alloc_new);

  // The saved grant exists only on an inbound request tracker
  a_set_trk_itrk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_ok && (tent.sf_op == SF_SET_TRK) |->
      (tent.t_hold ? (hold_msg && (trk_kind(ev.holder) == KIND_ITRK)) :
                     (!ev.is_new && (ev.kind == KIND_ITRK))));

  a_frel_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (on_tx || ack_tx) |-> |lnk_msg);

  // A victim snoop's grant is written in its own set
  a_hold_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_set |-> (addr_set(ev.hent.addr) == line_set));

  a_one_reader_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(push[0] && push[1] && out_msg[0].free_after && out_msg[1].free_after &&
      (out_msg[0].lslot == out_msg[1].lslot)));

  // Rows under t_hold read the holder's entry
  a_hold_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_st |-> ev.hent_vld);

  a_hold_save_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_save |-> tent.t_free);

  // The holder's victim slot is freed by the row's read, on the second port
  a_hold_vfree_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_vfree |-> defer_hold && !free1);

  // A peer-lost completion writes only a way that the filter hit, and
  // only invalid
  a_plost_sf_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_vld_r && (ev.hw == HW_PLOST) |->
      (sf_wr == plost_hit) &&
      (!sf_wr || (sf_hit && (sf_way == ev.sf_hit_way) && (sf_new.tag == line_tag) &&
                  (sf_new.st == FST_I) && !sf_new.pend)));

  a_stage_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_vld_r |-> $onehot(exec_case));
`endif

endmodule
