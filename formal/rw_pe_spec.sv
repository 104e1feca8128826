// =============================================================================
// rw_pe_spec.sv
// Expected engine transition for one keyed row
// =============================================================================

module rw_pe_spec
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_pe_pkg::*;
(
  // ---------------------------------------------------------------------------
  // Event and what it was keyed on
  // ---------------------------------------------------------------------------
  input rw_pe_src_e  i_src,
  input rw_evt_t     i_evt,
  input rw_trk_t     i_trk,
  input rw_state_t   i_state,
  input rw_trk_ent_t i_ent,
  input logic        i_holder_vld,
  input rw_trk_t     i_holder,
  input rw_state_t   i_hstate,
  input rw_trk_ent_t i_hent,
  input logic        i_sf_hit,
  input rw_way_t     i_sf_hit_way,
  input rw_sfway_t   i_sf_hit_ent,
  input rw_way_t     i_sf_alloc_way,
  input logic        i_sf_alloc_vic,
  input rw_sfway_t   i_sf_alloc_ent,
  input rw_slot_t    i_slot0,
  input rw_slot_t    i_slot1,
  input rw_epoch_t   i_rd_epoch,
  input rw_tent_t    i_row,

  // ---------------------------------------------------------------------------
  // Expected transition
  // ---------------------------------------------------------------------------
  output rw_tidx_t               o_tidx,
  output logic                   o_drop,
  output logic                   o_bad,
  output logic                   o_new,
  output logic                   o_kept,
  output logic                   o_victim,
  output logic                   o_st_vld,
  output rw_trk_t                o_st_trk,
  output rw_state_t              o_st_state,
  output rw_frel_e               o_st_frel,
  output logic                   o_free_vld,
  output logic                   o_ret_vld,
  output logic                   o_wr_vld,
  output rw_trk_t                o_wr_trk,
  output rw_trk_ent_t            o_wr_ent,
  output rw_trk_ent_t            o_wr_mask,
  output logic                   o_wr2_vld,
  output logic                   o_hwr_vld,
  output rw_trk_ent_t            o_hwr_ent,
  output rw_trk_ent_t            o_hwr_mask,
  output logic                   o_vfree_vld,
  output rw_slot_t               o_vfree_slot,
  output logic                   o_sf_vld,
  output rw_set_t                o_sf_set,
  output rw_way_t                o_sf_way,
  output logic                   o_sf_way_known,
  output rw_sfway_t              o_sf_ent,
  output rw_sfway_t              o_sf_mask,
  output logic        [N_OQ-1:0] o_oq_vld,
  output rw_omsg_t    [N_OQ-1:0] o_oq_msg,
  output rw_omsg_t    [N_OQ-1:0] o_oq_mask,
  output logic                   o_oq_clash,
  output logic                   o_err_vld,
  output logic        [     3:0] o_err_code
);

  // ---------------------------------------------------------------------------
  // Key
  // ---------------------------------------------------------------------------

  rw_ecode_e code;
  rw_fst_e   line_fst;
  rw_state_t key_state;
  logic      agent_side;

  assign o_new      = src_is_new(i_src);
  assign agent_side = kind_is_agent(trk_kind(i_trk));
  assign line_fst   = i_sf_hit ? i_sf_hit_ent.st : FST_I;

  always_comb begin
    code = i_evt.code;
    case (i_src)
      SRC_OTRK_TO, SRC_ITRK_TO: code = agent_side ? EV_A_TIMEOUT : EV_H_TIMEOUT;
      SRC_OTRK_PL, SRC_ITRK_PL: begin
        code = agent_side ? EV_A_PEERLOST : EV_H_PEERLOST;
        // A victim shown shared is finished as after a clean BackInv answer
        // (protocol specification, section 7.2)
        if ((trk_kind(i_trk) == KIND_ITRK) && i_ent.vshared) begin
          code = EV_A_L_SNPRSP;
        end
      end
      default: begin
        if ((i_src == SRC_FAB_DAT) && (i_evt.code == EV_H_F_WRDATA)) begin
          if (!i_evt.dirty) begin
            code = EV_H_F_WRDATA_C;
          end else if (i_evt.cst == CST_O) begin
            code = EV_H_F_WRDATA_O;
          end
        end
        if (code_folds(i_evt.code)) begin
          code = rw_ecode_e'(i_evt.code + ECODE_W'(line_fst));
        end
      end
    endcase
  end

  always_comb begin
    if (!o_new) begin
      key_state = i_state;
    end else if (i_holder_vld) begin
      key_state = i_hstate;
    end else begin
      key_state = ST_IDLE;
    end
  end

  assign o_tidx = {key_state, code};

  // A timeout carries its age epoch in the id field. When the stamp read
  // with its entry shows that the epoch has moved on, the timeout retires
  // nothing and writes nothing (microarchitecture specification, section
  // 7.5).
  assign o_drop = src_is_timeout(i_src) && (i_rd_epoch != rw_epoch_t'(i_evt.id));

  // ---------------------------------------------------------------------------
  // Entry the row works on
  // ---------------------------------------------------------------------------

  // A new event stands in for its own entry until commit stores it
  rw_trk_ent_t own;
  rw_trk_ent_t use_ent;
  rw_trk_t     subj;
  rw_slot_t    slot;
  rw_slot_t    vslot;
  rw_addr_t    line;
  logic        reqsnp;

  always_comb begin
    own = i_ent;
    if (o_new) begin
      own           = '0;
      own.addr      = i_evt.addr;
      own.code      = i_evt.code;
      own.req_node  = i_evt.node;
      own.req_id    = i_evt.id;
      own.aux_node  = i_evt.aux_node;
      own.aux_id    = i_evt.aux_id;
      own.peer_trk  = i_evt.peer_trk;
      own.peer_slot = i_evt.peer_slot;
      own.slot      = i_slot0;
      own.vslot     = i_slot1;
      own.cst       = i_evt.cst;
      own.nh        = i_evt.nh;
      own.fwd       = i_evt.fwd;
    end
  end

  // Under t_hold an event that finds no holder works on its own entry. An
  // agent-side event under t_hold sends its link messages for the holder,
  // with the holder's line, peer tracker and peer slot.
  logic     hold_on;
  logic     hold_lnk;
  rw_addr_t lnk_line;

  assign hold_on  = i_row.t_hold && i_holder_vld;
  assign hold_lnk = hold_on && agent_side;
  assign use_ent  = hold_on ? i_hent : own;
  assign subj     = hold_on ? i_holder : i_trk;
  assign slot     = use_ent.slot;
  assign vslot    = use_ent.vslot;
  assign line     = own.addr;
  assign lnk_line = hold_lnk ? i_hent.addr : line;
  assign reqsnp   = o_new || (code == EV_H_L_WRGO);

  // ---------------------------------------------------------------------------
  // Tracker actions
  // ---------------------------------------------------------------------------

  // A valid row is undefined for its event when it waits or parks without
  // a holder or from the wrong kind, allocates a filter way for anything but
  // an allocating link request, sets the filter for an existing tracker
  // without a way or from a saved grant that only an inbound request tracker
  // holds (the holder under t_hold, whose entry must have been read), reads
  // a victim slot of a tracker that has none, or sends
  // on a queue that the event's class did not check at admission
  // (microarchitecture specification, section 4.5). It is executed as an
  // invalid row. Every row is undefined for a new event with an error code
  // (an undefined opcode) and for a link response or data header that takes
  // EV_A_F_ERR (section 4.4).
  function automatic logic vslot_read(rw_tmsg_t tm);
    vslot_read = ((tm.dst == OQ_FAB_REQ) && (tm.var_ == 2'd1)) ||
                 ((tm.dst == OQ_FAB_DAT) && (tm.var_ == 2'd3));
  endfunction

  function automatic logic to_queue(rw_tent_t row, rw_oq_e q);
    to_queue = (row.msg0.dst == q) || (row.msg1.dst == q);
  endfunction

  rw_kind_e kind;
  rw_kind_e slot_kind;
  logic     other_holder;
  logic     snp_cls;
  logic     rsp_cls;
  logic     err_new;
  logic     lnk_misfit;
  logic     undef;

  assign kind         = trk_kind(i_trk);
  assign slot_kind    = (i_row.t_hold && i_holder_vld) ? trk_kind(i_holder) : kind;
  assign other_holder = i_holder_vld && (i_holder != i_trk);
  assign snp_cls      = (i_src == SRC_FAB_SNP) || (i_src == SRC_LNK_SNP);
  assign rsp_cls      = (i_src == SRC_FAB_RSP) || (i_src == SRC_FAB_DAT) ||
                        (i_src == SRC_LNK_RSP) || (i_src == SRC_LNK_DAT) ||
                        (i_src == SRC_OTRK_TO) || (i_src == SRC_ITRK_TO) ||
                        (i_src == SRC_OTRK_PL) || (i_src == SRC_ITRK_PL);

  assign err_new      = o_new && ((i_evt.code == EV_H_L_ERR) || (i_evt.code == EV_A_F_ERR));
  assign lnk_misfit   = ((i_src == SRC_LNK_RSP) || (i_src == SRC_LNK_DAT)) &&
                        (i_evt.code == EV_A_F_ERR);

  assign undef = err_new || lnk_misfit ||
                 (i_row.t_wait && !(other_holder && ((kind == KIND_OTRK) || (kind == KIND_ITRK)))) ||
                 (i_row.t_park && !(other_holder && (kind != KIND_OTRK))) ||
                 ((i_row.sf_op == SF_ALLOC) &&
                  !(o_new && (i_src == SRC_LNK_REQ) && code_allocates(i_evt.code))) ||
                 ((i_row.sf_op inside {SF_SET_I, SF_SET_S, SF_SET_O, SF_SET_E, SF_SET_EV,
                                       SF_VICDONE, SF_SET_TRK}) && !o_new && !agent_side) ||
                 ((i_row.sf_op == SF_VICDONE) && !o_new && (kind != KIND_ITRK)) ||
                 ((i_row.sf_op == SF_SET_TRK) &&
                  (i_row.t_hold ? !(hold_on && (trk_kind(i_holder) == KIND_ITRK)) :
                                  (o_new || (kind != KIND_ITRK)))) ||
                 ((vslot_read(i_row.msg0) || vslot_read(i_row.msg1)) && (slot_kind != KIND_ITRK)) ||
                 ((snp_cls || rsp_cls) && (to_queue(i_row, OQ_FAB_REQ) || to_queue(i_row, OQ_LNK_REQ))) ||
                 (rsp_cls && to_queue(i_row, OQ_LNK_SNP));

  logic      bad;
  rw_state_t nxt;

  assign bad   = (!i_row.vld || undef) && !o_drop;
  assign o_bad = bad;
  assign o_victim = (i_row.sf_op == SF_ALLOC) && !i_sf_hit && i_sf_alloc_vic;
  assign nxt = o_victim ? i_row.nxt_vic : i_row.nxt;
  assign o_kept   = !bad && !o_drop && !i_row.t_free &&
                    (!o_new || i_row.t_alloc || i_row.t_wait || i_row.t_park);

  always_comb begin
    o_st_vld   = !bad && !o_drop && (i_row.t_hold ? hold_on : o_kept);
    o_st_trk   = subj;
    o_st_state = nxt;
    o_st_frel  = (i_row.frel == FREL_ACK_TX) ? FREL_NONE : i_row.frel;
    o_free_vld = !bad && !o_drop && !o_new && i_row.t_free;
    o_ret_vld  = o_new && !o_kept;
  end

  // A new kept event stores its message. A save never changes the line, the
  // code or the requester, and is lost with a tracker that is not kept. A
  // new event that saves under t_hold writes the holder's entry.
  always_comb begin
    o_wr2_vld = !bad && o_new && i_row.save && hold_on;
    o_wr_vld  = !bad && !o_drop && !o_wr2_vld &&
                (o_new ? o_kept : (i_row.save && (!i_row.t_free || hold_on)));
    o_wr_trk = o_new ? i_trk : subj;
    o_wr_ent = '0;
    o_wr_mask = '0;
    if (o_new && o_kept) begin
      o_wr_ent.addr      = i_evt.addr;
      o_wr_ent.code      = i_evt.code;
      o_wr_ent.req_node  = i_evt.node;
      o_wr_ent.req_id    = i_evt.id;
      o_wr_mask.addr     = '1;
      o_wr_mask.code     = rw_ecode_e'('1);
      o_wr_mask.req_node = '1;
      o_wr_mask.req_id   = '1;
    end else if (!o_new) begin
      o_wr_ent.addr      = use_ent.addr;
      o_wr_ent.code      = use_ent.code;
      o_wr_ent.req_node  = use_ent.req_node;
      o_wr_ent.req_id    = use_ent.req_id;
      o_wr_mask.addr     = '1;
      o_wr_mask.code     = rw_ecode_e'('1);
      o_wr_mask.req_node = '1;
      o_wr_mask.req_id   = '1;
    end
  end

  // ---------------------------------------------------------------------------
  // Filter update
  // ---------------------------------------------------------------------------

  rw_fst_e ev_fst;
  rw_fst_e trk_fst;
  rw_cst_e dat2_cst;
  logic    has_dat2;

  always_comb begin
    has_dat2 = 1'b0;
    dat2_cst = CST_I;
    if ((i_row.msg0.dst == OQ_LNK_DAT) && (i_row.msg0.var_ == 2'd2)) begin
      has_dat2 = 1'b1;
      dat2_cst = cst_shared(msg_cst(i_row.msg0.st));
    end else if ((i_row.msg1.dst == OQ_LNK_DAT) && (i_row.msg1.var_ == 2'd2)) begin
      has_dat2 = 1'b1;
      dat2_cst = cst_shared(msg_cst(i_row.msg1.st));
    end
    ev_fst  = cst_to_fst(has_dat2 ? dat2_cst : i_evt.cst);
    trk_fst = cst_to_fst(has_dat2 ? dat2_cst : use_ent.cst);
  end

  // SF_SET_TRK under t_hold grants the holder's line over the holder's way,
  // which the snoop of its victim found in the same set
  logic hold_set;

  assign hold_set = hold_on && (i_row.sf_op == SF_SET_TRK);

  always_comb begin
    o_sf_vld       = !bad && !o_drop && (i_row.sf_op != SF_NONE) &&
                     (!o_new || i_sf_hit || (i_row.sf_op == SF_ALLOC) || hold_set) &&
                     !(o_new && (i_row.sf_op == SF_VICDONE));
    o_sf_set       = addr_set(line);
    o_sf_way       = i_sf_hit ? i_sf_hit_way : use_ent.way;
    o_sf_way_known = i_sf_hit || !o_new;
    o_sf_ent       = '0;
    o_sf_mask      = '0;
    case (i_row.sf_op)
      SF_ALLOC: begin
        o_sf_way       = i_sf_hit ? i_sf_hit_way : i_sf_alloc_way;
        o_sf_way_known = 1'b1;
        o_sf_ent.pin   = 1'b1;
        o_sf_mask.pin  = 1'b1;
        if (o_victim) begin
          o_sf_ent.tag   = i_sf_alloc_ent.tag;
          o_sf_ent.st    = i_sf_alloc_ent.st;
          o_sf_ent.pend  = 1'b1;
          o_sf_ent.owner = OWNER_W'(int'(i_trk) - ITRK_BASE);
          o_sf_mask      = '1;
        end
      end
      SF_SET_I, SF_SET_S, SF_SET_O, SF_SET_E, SF_SET_EV, SF_SET_TRK: begin
        o_sf_ent.tag  = addr_tag(line);
        o_sf_ent.pin  = i_row.sf_pin;
        o_sf_ent.pend = 1'b0;
        case (i_row.sf_op)
          SF_SET_I:   o_sf_ent.st = FST_I;
          SF_SET_S:   o_sf_ent.st = FST_S;
          SF_SET_O:   o_sf_ent.st = FST_O;
          SF_SET_E:   o_sf_ent.st = FST_E;
          SF_SET_TRK: o_sf_ent.st = trk_fst;
          default:    o_sf_ent.st = ev_fst;
        endcase
        o_sf_mask.tag  = '1;
        o_sf_mask.st   = rw_fst_e'('1);
        o_sf_mask.pin  = 1'b1;
        o_sf_mask.pend = 1'b1;
        if (hold_set) begin
          o_sf_way        = i_hent.way;
          o_sf_way_known  = 1'b1;
          o_sf_ent.tag    = addr_tag(i_hent.addr);
          o_sf_ent.owner  = OWNER_W'(int'(i_holder) - ITRK_BASE);
          o_sf_mask.owner = '1;
        end
      end
      SF_VICDONE: begin
        o_sf_way       = use_ent.way;
        o_sf_way_known = !o_new;
        o_sf_ent.tag   = addr_tag(line);
        o_sf_ent.st    = FST_I;
        o_sf_ent.pin   = 1'b1;
        o_sf_ent.pend  = 1'b0;
        o_sf_mask.tag  = '1;
        o_sf_mask.st   = rw_fst_e'('1);
        o_sf_mask.pin  = 1'b1;
        o_sf_mask.pend = 1'b1;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Messages
  // ---------------------------------------------------------------------------

  function automatic rw_cst_e msg_cst(rw_mst_e st);
    case (st)
      MST_EVT: msg_cst = i_evt.cst;
      MST_S:   msg_cst = CST_S;
      MST_E:   msg_cst = CST_E;
      MST_O:   msg_cst = CST_O;
      MST_M:   msg_cst = CST_M;
      MST_TRK: msg_cst = use_ent.cst;
      default: msg_cst = CST_I;
    endcase
  endfunction

  rw_node_t               req_node;
  rw_fid_t                req_id;
  logic     [ LTRK_W-1:0] peer_trk;
  logic     [LSLOT_W-1:0] peer_slot;
  rw_node_t               home_node;
  rw_fid_t                home_id;
  logic                   ack_parked;
  logic                   fwd_dat;

  // Link destinations come from a request, a snoop or a link WrGo, and
  // requester IDs from a request or a snoop. Both come from the entry
  // otherwise, because the slot of a link data header is the receiver's.
  // An agent-side event under t_hold sends to the holder's peer.
  always_comb begin
    req_node  = o_new ? i_evt.node : use_ent.req_node;
    req_id    = o_new ? i_evt.id : use_ent.req_id;
    peer_trk  = hold_lnk ? i_hent.peer_trk : (reqsnp ? i_evt.peer_trk : use_ent.peer_trk);
    peer_slot = hold_lnk ? i_hent.peer_slot : (reqsnp ? i_evt.peer_slot : use_ent.peer_slot);
    home_node = (i_src == SRC_FAB_RSP || i_src == SRC_FAB_DAT) ? i_evt.node : use_ent.aux_node;
    home_id   = (i_src == SRC_FAB_RSP || i_src == SRC_FAB_DAT) ? i_evt.aux_id : use_ent.aux_id;
  end

  // The tracker half of an ID is not defined under t_hold, only the slot
  rw_fid_t id_mask;

  assign id_mask = i_row.t_hold ? bridge_id('1, '0) : '1;

  assign ack_parked = (i_row.frel == FREL_ON_TX) && (i_row.msg1.dst == OQ_FAB_RSP) &&
                      (i_row.msg1.var_ == 2'd2);

  // A link grant of a stored state I is the local home's saved ErrRsp. The
  // grant goes to the peer as a poisoned ErrRsp, and only the home's CompAck
  // is left out, the row's FAB_RSP variant 2 or the implicit one of
  // FREL_ACK_TX. The row's other messages are sent.
  function automatic logic grant_trk(rw_tmsg_t tm);
    grant_trk = (tm.dst == OQ_LNK_DAT) && (tm.op == OP_COMP_DATA) && (tm.st == MST_TRK);
  endfunction

  function automatic logic comp_ack(rw_tmsg_t tm);
    comp_ack = (tm.dst == OQ_FAB_RSP) && (tm.var_ == 2'd2);
  endfunction

  logic     no_grant;
  rw_tmsg_t err_tm;

  assign no_grant = (grant_trk(i_row.msg0) || grant_trk(i_row.msg1)) && (use_ent.cst == CST_I);

  always_comb begin
    err_tm      = '0;
    err_tm.dst  = OQ_LNK_RSP;
    err_tm.op   = OP_ERR_RSP;
    err_tm.st   = MST_PSN;
    err_tm.var_ = 2'd0;
  end
  assign fwd_dat    = ((i_row.msg0.dst == OQ_FAB_DAT) && (i_row.msg0.var_ == 2'd2)) ||
                      ((i_row.msg1.dst == OQ_FAB_DAT) && (i_row.msg1.var_ == 2'd2));

  function automatic void build(input rw_tmsg_t tm, output rw_omsg_t msg, output rw_omsg_t mask);
    rw_cst_e cst;
    logic    psn;
    msg           = '0;
    mask          = '0;
    psn           = (tm.st == MST_PSN);
    cst           = msg_cst(tm.st);
    msg.dst       = tm.dst;
    msg.op        = tm.op;
    mask.dst      = rw_oq_e'('1);
    mask.op       = rw_op_e'('1);
    mask.rel_vld  = 1'b1;
    mask.rel_keep = 1'b1;
    if ((tm.dst == OQ_LNK_DAT) && (tm.var_ == 2'd2)) begin
      cst = cst_shared(cst);
    end
    msg.cst  = cst;
    mask.cst = rw_cst_e'('1);
    if (psn) begin
      msg.poison  = 1'b1;
      mask.poison = 1'b1;
    end
    if (((tm.dst == OQ_FAB_DAT) || (tm.dst == OQ_LNK_DAT)) && ((cst == CST_M) || (cst == CST_O))) begin
      msg.dirty  = 1'b1;
      mask.dirty = 1'b1;
    end

    case (tm.dst)
      OQ_FAB_REQ: begin
        msg.id  = bridge_id((tm.var_ == 2'd1) ? vslot : slot, subj);
        mask.id = id_mask;
        if (tm.var_ == 2'd0) begin
          msg.addr  = line;
          mask.addr = '1;
        end else if (o_victim) begin
          msg.addr  = {i_sf_alloc_ent.tag, addr_set(line)};
          mask.addr = '1;
        end else if (!o_new) begin
          msg.addr  = {use_ent.vtag, addr_set(line)};
          mask.addr = '1;
        end
      end
      OQ_FAB_SNP: begin
        msg.addr     = line;
        msg.req_vld  = (tm.var_ == 2'd1);
        mask.addr    = '1;
        mask.req_vld = 1'b1;
        if (tm.var_ == 2'd1) begin
          msg.req_node  = req_node;
          mask.req_node = '1;
        end
      end
      OQ_FAB_RSP: begin
        case (tm.var_)
          2'd1: begin
            msg.fwded  = fwd_dat;
            mask.fwded = 1'b1;
          end
          2'd2: begin
            msg.tgt  = home_node;
            msg.id   = home_id;
            mask.tgt = '1;
            mask.id  = '1;
          end
          default: begin
            msg.tgt   = req_node;
            msg.id    = req_id;
            msg.dbid  = bridge_id(slot, subj);
            mask.tgt  = '1;
            mask.id   = '1;
            mask.dbid = id_mask;
          end
        endcase
      end
      OQ_FAB_DAT: begin
        if (!psn) begin
          msg.dat_vld  = 1'b1;
          msg.lslot    = (tm.var_ == 2'd3) ? vslot : slot;
          mask.dat_vld = 1'b1;
          mask.lslot   = '1;
          // Victim WrData in state I reads no slot
          if ((tm.var_ == 2'd3) && (tm.op == OP_WR_DATA) && (cst == CST_I)) begin
            msg.lslot = NO_SLOT;
          end
        end
        if (tm.var_ == 2'd0) begin
          msg.tgt  = req_node;
          msg.id   = req_id;
          mask.tgt = '1;
          mask.id  = '1;
        end
        // Victim data answers the snooping home, or the home after its WrGo
        if (tm.var_ == 2'd3) begin
          msg.tgt  = (tm.op == OP_SNP_RSP_DATA) ? req_node : home_node;
          msg.id   = (tm.op == OP_SNP_RSP_DATA) ? req_id : home_id;
          mask.tgt = '1;
          mask.id  = '1;
        end
      end
      OQ_LNK_REQ: begin
        msg.addr     = lnk_line;
        msg.src_trk  = LTRK_W'(subj);
        msg.rslot    = LSLOT_W'(slot);
        msg.nh       = (tm.var_ == 2'd1);
        mask.addr    = '1;
        mask.src_trk = {LTRK_W{!i_row.t_hold}};
        mask.rslot   = '1;
        mask.nh      = 1'b1;
      end
      OQ_LNK_SNP: begin
        msg.addr     = lnk_line;
        msg.src_trk  = LTRK_W'(subj);
        msg.rslot    = LSLOT_W'(slot);
        mask.addr    = '1;
        mask.src_trk = {LTRK_W{!i_row.t_hold}};
        mask.rslot   = '1;
      end
      OQ_LNK_RSP: begin
        msg.addr     = lnk_line;
        msg.dst_trk  = peer_trk;
        mask.addr    = '1;
        mask.dst_trk = '1;
        if (tm.var_ == 2'd1) begin
          msg.rslot  = LSLOT_W'(slot);
          mask.rslot = '1;
        end
      end
      OQ_LNK_DAT: begin
        msg.addr     = lnk_line;
        msg.dst_trk  = peer_trk;
        msg.rslot    = peer_slot;
        mask.addr    = '1;
        mask.dst_trk = '1;
        mask.rslot   = '1;
        if (!psn) begin
          msg.dat_vld  = 1'b1;
          msg.lslot    = slot;
          mask.dat_vld = 1'b1;
          mask.lslot   = '1;
        end
        if (tm.var_ == 2'd0) begin
          msg.free_after  = 1'b1;
          mask.free_after = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  // Error completion of a row that is not valid, by the class of the event
  function automatic void complete(output rw_omsg_t msg, output rw_omsg_t mask);
    msg          = '0;
    mask         = '0;
    mask.dst     = rw_oq_e'('1);
    mask.op      = rw_op_e'('1);
    mask.cst     = rw_cst_e'('1);
    mask.poison  = 1'b1;
    mask.rel_vld = 1'b1;
    case (i_src)
      SRC_FAB_REQ: begin
        case (i_evt.code)
          EV_H_F_WB_M, EV_H_F_WB_O, EV_A_F_ERR: begin
            msg.dst    = OQ_FAB_RSP;
            msg.op     = OP_ERR_RSP;
            msg.poison = 1'b1;
          end
          EV_H_F_EVICT: begin
            msg.dst     = OQ_FAB_RSP;
            msg.op      = OP_COMP;
            mask.cst    = rw_cst_e'('0);
            mask.poison = 1'b0;
          end
          default: begin
            msg.dst    = OQ_FAB_DAT;
            msg.op     = OP_COMP_DATA;
            msg.poison = 1'b1;
          end
        endcase
      end
      SRC_LNK_REQ: begin
        msg.dst    = OQ_LNK_DAT;
        msg.op     = OP_COMP_DATA;
        msg.poison = 1'b1;
      end
      SRC_FAB_SNP: begin
        if ((line_fst == FST_O) || (line_fst == FST_E)) begin
          msg.dst    = OQ_FAB_DAT;
          msg.op     = OP_SNP_RSP_DATA;
          msg.poison = 1'b1;
        end else begin
          msg.dst = OQ_FAB_RSP;
          msg.op  = OP_SNP_RSP;
        end
      end
      default: begin
        msg.dst = OQ_LNK_RSP;
        msg.op  = OP_SNP_RSP;
      end
    endcase
  endfunction

  // Fast release record. It rides on the row's link data message, or on its
  // first link message when there is none. FREL_ACK_TX sends the home's
  // CompAck with it and keeps the tracker, and has no record when the grant
  // goes out as ErrRsp.
  rw_oq_e rel_q;
  logic   rel_on;
  logic   rel_keep;
  logic   rel_park;

  always_comb begin
    rel_q = OQ_NONE;
    if ((i_row.msg0.dst == OQ_LNK_DAT) || (i_row.msg1.dst == OQ_LNK_DAT)) begin
      rel_q = no_grant ? OQ_LNK_RSP : OQ_LNK_DAT;
    end else if (i_row.msg0.dst >= OQ_LNK_REQ) begin
      rel_q = i_row.msg0.dst;
    end else if (i_row.msg1.dst >= OQ_LNK_REQ) begin
      rel_q = i_row.msg1.dst;
    end
  end

  assign rel_keep = (i_row.frel == FREL_ACK_TX);
  assign rel_on   = ((i_row.frel == FREL_ON_TX) || (rel_keep && !no_grant)) && (rel_q != OQ_NONE);
  assign rel_park = rel_keep || (ack_parked && !no_grant);

  always_comb begin
    rw_omsg_t msg;
    rw_omsg_t mask;
    rw_tmsg_t tm;
    msg        = '0;
    mask       = '0;
    tm         = '0;
    o_oq_vld   = '0;
    o_oq_msg   = '0;
    o_oq_mask  = '0;
    o_oq_clash = 1'b0;
    if (bad) begin
      if (o_new) begin
        complete(msg, mask);
        o_oq_vld[msg.dst-1]  = 1'b1;
        o_oq_msg[msg.dst-1]  = msg;
        o_oq_mask[msg.dst-1] = mask;
      end
    end else if (!o_drop) begin
      // Row messages. Two that need one queue cannot both be sent.
      for (int i = 0; i < 2; i++) begin
        tm = (i == 0) ? i_row.msg0 : i_row.msg1;
        if ((tm.dst != OQ_NONE) && !((i == 1) && ack_parked) && !(no_grant && comp_ack(tm))) begin
          build((no_grant && grant_trk(tm)) ? err_tm : tm, msg, mask);
          o_oq_clash           = o_oq_clash || o_oq_vld[msg.dst-1];
          o_oq_vld[msg.dst-1]  = 1'b1;
          o_oq_msg[msg.dst-1]  = msg;
          o_oq_mask[msg.dst-1] = mask;
        end
      end

      if (rel_on) begin
        o_oq_msg[rel_q-1].rel_vld   = 1'b1;
        o_oq_msg[rel_q-1].rel_keep  = rel_keep;
        o_oq_msg[rel_q-1].rel_trk   = i_trk;
        o_oq_msg[rel_q-1].park_vld  = rel_park;
        o_oq_msg[rel_q-1].park_node = home_node;
        o_oq_msg[rel_q-1].park_id   = home_id;
        o_oq_mask[rel_q-1].rel_trk  = {TRK_IDX_W{!rel_keep}};
        o_oq_mask[rel_q-1].park_vld = 1'b1;
        if (rel_park) begin
          o_oq_mask[rel_q-1].park_node = '1;
          o_oq_mask[rel_q-1].park_id   = '1;
        end
      end

      // Back-invalidation of the victim
      if (o_victim) begin
        msg                     = '0;
        mask                    = '0;
        msg.dst                 = OQ_LNK_SNP;
        msg.op                  = OP_BACK_INV;
        msg.addr                = {i_sf_alloc_ent.tag, addr_set(line)};
        msg.src_trk             = LTRK_W'(i_trk);
        msg.rslot               = LSLOT_W'(own.vslot);
        mask.dst                = rw_oq_e'('1);
        mask.op                 = rw_op_e'('1);
        mask.addr               = '1;
        mask.src_trk            = '1;
        mask.rslot              = '1;
        mask.rel_vld            = 1'b1;
        o_oq_vld[OQ_LNK_SNP-1]  = 1'b1;
        o_oq_msg[OQ_LNK_SNP-1]  = msg;
        o_oq_mask[OQ_LNK_SNP-1] = mask;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Holder entry and victim slot
  // ---------------------------------------------------------------------------

  // Under t_hold the holder's entry is written for a save, for its victim
  // slot freed by SLOT_VFREE and for its data slot that a link data message
  // of the row reads and frees. A freed slot leaves the entry.
  function automatic logic reads_frees(rw_tmsg_t tm);
    reads_frees = (tm.dst == OQ_LNK_DAT) && (tm.var_ == 2'd0) && (tm.st != MST_PSN) &&
                  !(no_grant && grant_trk(tm));
  endfunction

  logic hold_vfree;
  logic hold_sfree;

  assign hold_vfree = hold_on && (i_row.slot_op == SLOT_VFREE) && (i_hent.vslot != NO_SLOT);
  assign hold_sfree = hold_on && (reads_frees(i_row.msg0) || reads_frees(i_row.msg1));

  always_comb begin
    o_hwr_vld = !bad && !o_drop && hold_on &&
                (i_row.save || hold_vfree || (hold_sfree && (i_hent.slot != NO_SLOT)));
    o_hwr_ent = '0;
    o_hwr_mask = '0;
    o_hwr_ent.addr = i_hent.addr;
    o_hwr_mask.addr = '1;
    if (hold_vfree) begin
      o_hwr_ent.vslot  = NO_SLOT;
      o_hwr_mask.vslot = '1;
    end
    if (hold_sfree) begin
      o_hwr_ent.slot  = NO_SLOT;
      o_hwr_mask.slot = '1;
    end
  end

  // A victim slot is freed by SLOT_VFREE, by t_free and by a row that arms
  // FREL_ON_ACK or FREL_ON_TX. FREL_ACK_TX keeps the tracker and its slot.
  always_comb begin
    o_vfree_vld  = 1'b0;
    o_vfree_slot = NO_SLOT;
    if (!bad && !o_drop) begin
      if (hold_vfree) begin
        o_vfree_vld  = 1'b1;
        o_vfree_slot = i_hent.vslot;
      end else if (!o_new) begin
        o_vfree_vld  = (own.vslot != NO_SLOT) &&
                       (((i_row.slot_op == SLOT_VFREE) && !hold_on) || i_row.t_free ||
                        (i_row.frel == FREL_ON_ACK) || (i_row.frel == FREL_ON_TX));
        o_vfree_slot = own.vslot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  assign o_err_vld  = !o_drop && (bad || (i_row.err != 4'd0));
  assign o_err_code = bad ? ERR_BAD_ROW : i_row.err;

endmodule
