// =============================================================================
// rw_pe_sel.sv
// Engine select stage, arbitration and admission
// =============================================================================

module rw_pe_sel
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_pe_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Mode
  input logic       i_en,
  input logic [1:0] i_qsc_step,
  input logic       i_esc_home,
  input logic       i_esc_agent,

  // Sources
  input  logic    [N_SRC-1:0] i_src_vld,
  input  rw_evt_t [N_SRC-1:0] i_src_evt,
  input  logic                i_wake_req_resend,
  input  logic                i_wake_req_moved,
  output logic    [N_SRC-1:0] o_src_pop,

  // Fast release
  input logic i_rel_block,
  input logic i_rel_claim,

  // Resources
  input  logic     [N_KIND-1:0] i_trk_avail,
  input  rw_trk_t  [N_KIND-1:0] i_trk_free_id,
  output logic     [N_KIND-1:0] o_trk_alloc,
  input  logic     [N_KIND-1:0] i_slot_avail1,
  input  logic     [N_KIND-1:0] i_slot_avail2,
  input  rw_slot_t [       1:0] i_slot_free_id,
  output logic                  o_slot_alloc_vld,
  output rw_kind_e              o_slot_alloc_cls,
  output logic                  o_slot_alloc_two,
  input  logic     [  N_OQ-1:0] i_oq_afull,

  // Lookup
  input  logic       i_lkp_ready,
  output logic       o_pick_vld,
  output logic       o_pick_new,
  output logic       o_pick_sf,
  output logic       o_pick_to_otrk,
  output logic       o_pick_to_itrk,
  output rw_addr_t   o_pick_addr,
  output rw_trk_t    o_pick_trk,
  output logic       o_pick_otrk,
  output logic       o_pick_itrk,
  output logic       o_cand_vld,
  output rw_pe_sel_t o_cand,
  output logic       o_take
);

  // ---------------------------------------------------------------------------
  // Source properties
  // ---------------------------------------------------------------------------

  function automatic rw_cls_e src_cls(rw_pe_src_e src);
    case (src)
      SRC_FAB_REQ, SRC_LNK_REQ, SRC_WAKE_REQ: src_cls = CLS_REQ;
      SRC_FAB_SNP, SRC_LNK_SNP, SRC_WAKE_SNP: src_cls = CLS_SNP;
      default:                                src_cls = CLS_RSP;
    endcase
  endfunction

  function automatic rw_kind_e src_kind(rw_pe_src_e src);
    case (src)
      SRC_FAB_SNP: src_kind = KIND_SNP_OUT;
      SRC_LNK_REQ: src_kind = KIND_ITRK;
      SRC_LNK_SNP: src_kind = KIND_SNP_IN;
      default:     src_kind = KIND_OTRK;
    endcase
  endfunction

  // First requester after the last grant, in rotation
  function automatic logic [7:0] rr_pick(logic [7:0] req, logic [2:0] last);
    logic       found;
    logic [2:0] idx;
    rr_pick = '0;
    found   = 1'b0;
    for (int i = 1; i <= 8; i++) begin
      idx = last + 3'(i);
      if (!found && req[idx]) begin
        rr_pick[idx] = 1'b1;
        found        = 1'b1;
      end
    end
  endfunction

  function automatic logic [2:0] onehot_idx(logic [7:0] vec);
    onehot_idx = '0;
    for (int i = 0; i < 8; i++) begin
      if (vec[i]) begin
        onehot_idx = 3'(i);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------

  // Only inbound requests reserve two slots
  logic unused_avail2;
  assign unused_avail2 = ^{i_slot_avail2[KIND_SNP_IN], i_slot_avail2[KIND_SNP_OUT],
                           i_slot_avail2[KIND_OTRK]};

  logic             room_rsp;
  logic             room_snp;
  logic             room_all;
  logic             wake_snp_snoop;
  logic [N_SRC-1:0] admit;

  assign room_rsp = ~|(i_oq_afull & OQ_RSP_REACH);
  assign room_snp = ~|(i_oq_afull & OQ_SNP_REACH);
  assign room_all = ~|i_oq_afull;

  // Snoops never wait for request-queue room, which drains only on request
  // credit that a home may withhold until the snoop is answered. A parked
  // inbound request is woken on the snoop source but replays its request, so
  // it still needs room in every queue.
  assign wake_snp_snoop = kind_is_snoop(trk_kind(i_src_evt[SRC_WAKE_SNP].trk));

  // Every admission term but queue room. The almost-full flags arrive late
  // in the cycle, so room is applied to each class after its rotation pick.
  always_comb begin
    admit = '0;

    admit[SRC_FAB_REQ] = i_src_vld[SRC_FAB_REQ] && !i_esc_home && (i_qsc_step == 2'd0) &&
                         i_trk_avail[KIND_OTRK] && i_slot_avail1[KIND_OTRK];
    admit[SRC_LNK_REQ] = i_src_vld[SRC_LNK_REQ] && !i_esc_agent && (i_qsc_step < 2'd2) &&
                         i_trk_avail[KIND_ITRK] && i_slot_avail2[KIND_ITRK];
    admit[SRC_FAB_SNP] = i_src_vld[SRC_FAB_SNP] && (i_qsc_step < 2'd3) &&
                         i_trk_avail[KIND_SNP_OUT] && i_slot_avail1[KIND_SNP_OUT];
    admit[SRC_LNK_SNP] = i_src_vld[SRC_LNK_SNP] && (i_qsc_step < 2'd3) &&
                         i_trk_avail[KIND_SNP_IN] && i_slot_avail1[KIND_SNP_IN];

    admit[SRC_WAKE_SNP] = i_src_vld[SRC_WAKE_SNP];
    admit[SRC_WAKE_REQ] = i_src_vld[SRC_WAKE_REQ];

    // An armed CompAck at the head belongs to fast release. The claim comes
    // late from the head's code, so it is applied after the arbitration.
    admit[SRC_FAB_RSP] = i_src_vld[SRC_FAB_RSP];
    admit[SRC_FAB_DAT] = i_src_vld[SRC_FAB_DAT];
    admit[SRC_LNK_RSP] = i_src_vld[SRC_LNK_RSP];
    admit[SRC_LNK_DAT] = i_src_vld[SRC_LNK_DAT];
    admit[SRC_OTRK_TO] = i_src_vld[SRC_OTRK_TO];
    admit[SRC_ITRK_TO] = i_src_vld[SRC_ITRK_TO];
    admit[SRC_OTRK_PL] = i_src_vld[SRC_OTRK_PL];
    admit[SRC_ITRK_PL] = i_src_vld[SRC_ITRK_PL];
  end

  // ---------------------------------------------------------------------------
  // Class arbitration
  // ---------------------------------------------------------------------------

  logic [         7:0] snp_req;
  logic [         7:0] snp_req_snoop;
  logic [         7:0] req_req;
  logic [         7:0] snp_gnt;
  logic [         7:0] snp_gnt_all;
  logic [         7:0] snp_gnt_snoop;
  logic [         7:0] req_gnt;
  logic [         2:0] rsp_last_r;
  logic [         2:0] snp_last_r;
  logic [         2:0] req_last_r;
  logic [STARVE_W-1:0] snp_lost_r;
  logic [STARVE_W-1:0] req_lost_r;
  logic                snp_limit;
  logic                req_limit;
  logic                snp_any;
  logic                req_any;
  logic                snp_starved;
  logic                req_starved;

  assign snp_req = {5'd0, admit[SRC_WAKE_SNP], admit[SRC_LNK_SNP], admit[SRC_FAB_SNP]};
  assign req_req = {5'd0, admit[SRC_WAKE_REQ], admit[SRC_LNK_REQ], admit[SRC_FAB_REQ]};

  // Snoop requests without a woken inbound request, for a cycle without full
  // room
  assign snp_req_snoop = {
    5'd0, admit[SRC_WAKE_SNP] && wake_snp_snoop, admit[SRC_LNK_SNP], admit[SRC_FAB_SNP]
  };

  // Each class shares one room term, except a woken inbound request on the
  // snoop source. Its snoop class is picked both with and without it, and
  // full room chooses between the two.
  assign snp_gnt_all   = rr_pick(snp_req, snp_last_r);
  assign snp_gnt_snoop = rr_pick(snp_req_snoop, snp_last_r);
  assign snp_gnt       = room_all ? snp_gnt_all : snp_gnt_snoop;
  assign req_gnt       = rr_pick(req_req, req_last_r);

  assign snp_any = room_snp && (|snp_req_snoop || (room_all && admit[SRC_WAKE_SNP]));
  assign req_any = room_all && (|req_req);

  // Starvation limits come from the counters alone, off the source paths
  assign snp_limit   = snp_lost_r >= STARVE_W'(STARVE_LIMIT);
  assign req_limit   = req_lost_r >= STARVE_W'(STARVE_LIMIT);
  assign snp_starved = snp_limit && snp_any;
  assign req_starved = req_limit && req_any;

  // The response class and the winner are formed both with the fabric
  // response head and without it, and the fast release claim picks one
  // last, because it is decoded from the head's code late in the cycle.
  //
  // A starved snoop goes first, so it waits at most STARVE_LIMIT selections
  // and a starved request at most one more. Otherwise responses go ahead of
  // snoops and snoops ahead of requests. The winning class is one-hot and
  // set only when that class has an eligible source.
  logic [1:0][      7:0] rsp_req_c;
  logic [1:0][      7:0] rsp_gnt_c;
  logic [1:0]            rsp_any_c;
  logic [1:0]            win_rsp_c;
  logic [1:0]            win_snp_c;
  logic [1:0]            win_req_c;
  logic [1:0][N_SRC-1:0] gnt_c;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      rsp_req_c[c] = {
        admit[SRC_ITRK_PL],
        admit[SRC_OTRK_PL],
        admit[SRC_ITRK_TO],
        admit[SRC_OTRK_TO],
        admit[SRC_LNK_DAT],
        admit[SRC_LNK_RSP],
        admit[SRC_FAB_DAT],
        admit[SRC_FAB_RSP] && (c == 0)
      };
      rsp_gnt_c[c] = rr_pick(rsp_req_c[c], rsp_last_r);
      rsp_any_c[c] = room_rsp && (|rsp_req_c[c]);

      win_rsp_c[c] = rsp_any_c[c] && !snp_starved && !req_starved;
      win_snp_c[c] = snp_any && (snp_limit || (!req_starved && !rsp_any_c[c]));
      win_req_c[c] = req_any && !snp_starved && (req_limit || (!rsp_any_c[c] && !snp_any));

      gnt_c[c] = '0;
      gnt_c[c][SRC_FAB_RSP] = win_rsp_c[c] && rsp_gnt_c[c][0];
      gnt_c[c][SRC_FAB_DAT] = win_rsp_c[c] && rsp_gnt_c[c][1];
      gnt_c[c][SRC_LNK_RSP] = win_rsp_c[c] && rsp_gnt_c[c][2];
      gnt_c[c][SRC_LNK_DAT] = win_rsp_c[c] && rsp_gnt_c[c][3];
      gnt_c[c][SRC_OTRK_TO] = win_rsp_c[c] && rsp_gnt_c[c][4];
      gnt_c[c][SRC_ITRK_TO] = win_rsp_c[c] && rsp_gnt_c[c][5];
      gnt_c[c][SRC_OTRK_PL] = win_rsp_c[c] && rsp_gnt_c[c][6];
      gnt_c[c][SRC_ITRK_PL] = win_rsp_c[c] && rsp_gnt_c[c][7];
      gnt_c[c][SRC_FAB_SNP] = win_snp_c[c] && snp_gnt[0];
      gnt_c[c][SRC_LNK_SNP] = win_snp_c[c] && snp_gnt[1];
      gnt_c[c][SRC_WAKE_SNP] = win_snp_c[c] && snp_gnt[2];
      gnt_c[c][SRC_FAB_REQ] = win_req_c[c] && req_gnt[0];
      gnt_c[c][SRC_LNK_REQ] = win_req_c[c] && req_gnt[1];
      gnt_c[c][SRC_WAKE_REQ] = win_req_c[c] && req_gnt[2];
    end
  end

  logic [      7:0] rsp_gnt;
  logic             rsp_any;
  logic             win_rsp;
  logic             win_snp;
  logic             win_req;
  logic [N_SRC-1:0] gnt;
  logic             go;

  assign rsp_gnt = i_rel_claim ? rsp_gnt_c[1] : rsp_gnt_c[0];
  assign rsp_any = i_rel_claim ? rsp_any_c[1] : rsp_any_c[0];
  assign win_rsp = i_rel_claim ? win_rsp_c[1] : win_rsp_c[0];
  assign win_snp = i_rel_claim ? win_snp_c[1] : win_snp_c[0];
  assign win_req = i_rel_claim ? win_req_c[1] : win_req_c[0];
  assign gnt     = i_rel_claim ? gnt_c[1] : gnt_c[0];

  // ---------------------------------------------------------------------------
  // Candidate
  // ---------------------------------------------------------------------------

  rw_pe_src_e src;
  rw_evt_t    evt;

  always_comb begin
    src = SRC_FAB_REQ;
    evt = '0;
    for (int s = 0; s < N_SRC; s++) begin
      if (gnt[s]) begin
        src = rw_pe_src_e'(s);
        evt = i_src_evt[s];
      end
    end
  end

  always_comb begin
    o_cand        = '0;
    o_cand.src    = src;
    o_cand.cls    = src_cls(src);
    o_cand.is_new = src_is_new(src);
    o_cand.evt    = evt;
    o_cand.resend = (src == SRC_WAKE_REQ) && i_wake_req_resend;
    o_cand.moved  = (src == SRC_WAKE_REQ) && i_wake_req_resend && i_wake_req_moved;
    o_cand.slot0  = i_slot_free_id[0];
    o_cand.slot1  = i_slot_free_id[1];
    if (src_is_new(src)) begin
      o_cand.kind = src_kind(src);
      o_cand.trk  = i_trk_free_id[src_kind(src)];
    end else begin
      o_cand.kind = trk_kind(evt.trk);
      o_cand.trk  = evt.trk;
    end
    o_cand.evt.trk     = o_cand.trk;
    o_cand.evt.trk_vld = !src_is_new(src) && evt.trk_vld;
  end

  // Nothing is taken while disabled, or while a fast release waits on the
  // pipeline, so the release is never starved by new events on its line.
  // Both stop the take only. The winner is the same without them, so the
  // CAM and filter reads are issued from the pick, which keeps the release
  // compares of every stage off the read address and enable. A grant exists
  // exactly when some class has an eligible source, so the pick's valid and
  // each pop skip the reduction of the grants.
  assign o_pick_vld = i_en && (rsp_any || snp_any || req_any);
  assign o_cand_vld = o_pick_vld && !i_rel_block;
  assign o_take     = o_cand_vld && i_lkp_ready;
  assign go         = i_en && !i_rel_block && i_lkp_ready;
  assign o_src_pop  = go ? gnt : '0;

  // The read ports take the pick's kind, address and tracker straight from
  // the grants rather than through the encoded source of the candidate.
  // Only the new-event sources compare and read the filter, and only the
  // others read their tracker. A timeout is flagged per bank, because its
  // stamp is read from the bank's offer register and not by tracker ID.
  assign o_pick_new     = gnt[SRC_FAB_REQ] || gnt[SRC_FAB_SNP] || gnt[SRC_LNK_REQ] ||
                          gnt[SRC_LNK_SNP];
  assign o_pick_sf      = gnt[SRC_LNK_REQ] || gnt[SRC_FAB_SNP];
  assign o_pick_to_otrk = gnt[SRC_OTRK_TO];
  assign o_pick_to_itrk = gnt[SRC_ITRK_TO];

  // The bank of each source's tracker is decoded ahead of the grant, so a
  // bank's entry read enable is one AND-OR of the grants and never waits for
  // the pick's tracker ID and its range compare. The tracker and the banks
  // are formed for both grants of the claim, which picks one last.
  logic    [N_SRC-1:0] src_otrk;
  logic    [N_SRC-1:0] src_itrk;
  rw_trk_t [      1:0] pick_trk_c;

  always_comb begin
    pick_trk_c = '0;
    src_otrk   = '0;
    src_itrk   = '0;
    for (int s = 0; s < N_SRC; s++) begin
      if (!src_is_new(rw_pe_src_e'(s))) begin
        for (int c = 0; c < 2; c++) begin
          pick_trk_c[c] |= gnt_c[c][s] ? i_src_evt[s].trk : '0;
        end
        src_otrk[s] = trk_in_otrk(i_src_evt[s].trk);
        src_itrk[s] = trk_in_itrk(i_src_evt[s].trk);
      end
    end
  end

  assign o_pick_trk  = i_rel_claim ? pick_trk_c[1] : pick_trk_c[0];
  assign o_pick_otrk = i_rel_claim ? |(gnt_c[1] & src_otrk) : |(gnt_c[0] & src_otrk);
  assign o_pick_itrk = i_rel_claim ? |(gnt_c[1] & src_itrk) : |(gnt_c[0] & src_itrk);

  // ---------------------------------------------------------------------------
  // Pick address
  // ---------------------------------------------------------------------------

  // The CAM and the filter read the address only for a new-event pick, so
  // it is formed as if the pick were one. Whether the response class or a
  // wake wins, and the fast release claim, then never reach its select.
  // When a class grants one of its two new-event sources, that source is
  // also the first of the two in the class rotation, so the fabric snoop
  // goes first unless it had the last snoop grant and the link snoop waits.
  // A request goes ahead of a snoop only with room in every queue.
  logic     snp_fab_first;
  logic     req_new;
  logic     snp_all;
  logic     req_first;
  rw_addr_t addr_req;
  rw_addr_t addr_snp;

  assign snp_fab_first = admit[SRC_FAB_SNP] && (!admit[SRC_LNK_SNP] || (snp_last_r != 3'd0));
  assign req_new       = req_gnt[0] || req_gnt[1];
  assign snp_all       = |snp_req;
  assign req_first     = room_all && req_new && !(snp_limit && snp_all) && (req_limit || !snp_all);
  assign addr_req      = req_gnt[0] ? i_src_evt[SRC_FAB_REQ].addr : i_src_evt[SRC_LNK_REQ].addr;
  assign addr_snp      = snp_fab_first ? i_src_evt[SRC_FAB_SNP].addr : i_src_evt[SRC_LNK_SNP].addr;
  assign o_pick_addr   = req_first ? addr_req : addr_snp;

  // ---------------------------------------------------------------------------
  // Preallocation
  // ---------------------------------------------------------------------------

  // Each new-event source has a kind of its own, so its pop is the
  // allocation of that kind
  always_comb begin
    o_trk_alloc               = '0;
    o_trk_alloc[KIND_OTRK]    = o_src_pop[SRC_FAB_REQ];
    o_trk_alloc[KIND_ITRK]    = o_src_pop[SRC_LNK_REQ];
    o_trk_alloc[KIND_SNP_OUT] = o_src_pop[SRC_FAB_SNP];
    o_trk_alloc[KIND_SNP_IN]  = o_src_pop[SRC_LNK_SNP];
  end

  assign o_slot_alloc_vld = |o_trk_alloc;
  assign o_slot_alloc_cls = o_cand.kind;
  assign o_slot_alloc_two = o_cand.kind == KIND_ITRK;

  // ---------------------------------------------------------------------------
  // Rotation and starvation counters
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_last_r <= 3'd7;
      snp_last_r <= 3'd7;
      req_last_r <= 3'd7;
      snp_lost_r <= '0;
      req_lost_r <= '0;
    end else if (o_take) begin
      if (win_rsp) begin
        rsp_last_r <= onehot_idx(rsp_gnt);
      end
      if (win_snp) begin
        snp_last_r <= onehot_idx(snp_gnt);
      end
      if (win_req) begin
        req_last_r <= onehot_idx(req_gnt);
      end

      if (win_snp || !snp_any) begin
        snp_lost_r <= '0;
      end else if (!snp_limit) begin
        snp_lost_r <= snp_lost_r + 1'b1;
      end

      if (win_req || !req_any) begin
        req_lost_r <= '0;
      end else if (!req_limit) begin
        req_lost_r <= req_lost_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt));

  a_win_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({win_rsp, win_snp, win_req}));

  // The valid and the pops skip the reduction of the grants
  a_pick_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_vld == (i_en && (|gnt)));

  a_pop_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_src_pop == (o_take ? gnt : '0));

  a_pop_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_src_pop & ~i_src_vld) == '0);

  a_alloc_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_trk_alloc));

  // No push can be admitted into an almost-full queue it may reach
  logic cand_room;

  always_comb begin
    if (o_cand.cls == CLS_RSP) begin
      cand_room = room_rsp;
    end else if ((o_cand.cls == CLS_SNP) && kind_is_snoop(o_cand.kind)) begin
      cand_room = room_snp;
    end else begin
      cand_room = room_all;
    end
  end

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> cand_room);

  a_new_resources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_take && o_cand.is_new |-> i_trk_avail[o_cand.kind] && i_slot_avail1[o_cand.kind]);

  a_pick_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick_vld && o_cand.is_new |-> o_pick_addr == o_cand.evt.addr);

  a_pick_trk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick_vld && !o_cand.is_new |-> o_pick_trk == o_cand.trk);

  a_pick_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick_vld && !o_cand.is_new |->
      (o_pick_otrk == trk_in_otrk(o_pick_trk)) && (o_pick_itrk == trk_in_itrk(o_pick_trk)));

  a_pick_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick_vld |-> (o_pick_new == o_cand.is_new) &&
                   (o_pick_to_otrk == (o_cand.src == SRC_OTRK_TO)) &&
                   (o_pick_to_itrk == (o_cand.src == SRC_ITRK_TO)) &&
                   (o_pick_sf == ((o_cand.src == SRC_LNK_REQ) || (o_cand.src == SRC_FAB_SNP))));

  a_starve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snp_lost_r <= STARVE_W'(STARVE_LIMIT) && req_lost_r <= STARVE_W'(STARVE_LIMIT));
`endif

endmodule
