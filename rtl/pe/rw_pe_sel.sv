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
  logic             wake_snp_room;
  logic [N_SRC-1:0] elig;

  assign room_rsp = ~|(i_oq_afull & OQ_RSP_REACH);
  assign room_snp = ~|(i_oq_afull & OQ_SNP_REACH);
  assign room_all = ~|i_oq_afull;

  // Snoops never wait for request-queue room, which drains only on request
  // credit that a home may withhold until the snoop is answered. A parked
  // inbound request is woken on the snoop source but replays its request, so
  // it still needs room in every queue.
  assign wake_snp_room = kind_is_snoop(trk_kind(i_src_evt[SRC_WAKE_SNP].trk)) ? room_snp : room_all;

  always_comb begin
    elig = '0;

    elig[SRC_FAB_REQ] = i_src_vld[SRC_FAB_REQ] && room_all && !i_esc_home &&
                        (i_qsc_step == 2'd0) && i_trk_avail[KIND_OTRK] &&
                        i_slot_avail1[KIND_OTRK];
    elig[SRC_LNK_REQ] = i_src_vld[SRC_LNK_REQ] && room_all && !i_esc_agent &&
                        (i_qsc_step < 2'd2) && i_trk_avail[KIND_ITRK] &&
                        i_slot_avail2[KIND_ITRK];
    elig[SRC_FAB_SNP] = i_src_vld[SRC_FAB_SNP] && room_snp && (i_qsc_step < 2'd3) &&
                        i_trk_avail[KIND_SNP_OUT] && i_slot_avail1[KIND_SNP_OUT];
    elig[SRC_LNK_SNP] = i_src_vld[SRC_LNK_SNP] && room_snp && (i_qsc_step < 2'd3) &&
                        i_trk_avail[KIND_SNP_IN] && i_slot_avail1[KIND_SNP_IN];

    elig[SRC_WAKE_SNP] = i_src_vld[SRC_WAKE_SNP] && wake_snp_room;
    elig[SRC_WAKE_REQ] = i_src_vld[SRC_WAKE_REQ] && room_all;

    // An armed CompAck at the head belongs to fast release
    elig[SRC_FAB_RSP] = i_src_vld[SRC_FAB_RSP] && room_rsp && !i_rel_claim;
    elig[SRC_FAB_DAT] = i_src_vld[SRC_FAB_DAT] && room_rsp;
    elig[SRC_LNK_RSP] = i_src_vld[SRC_LNK_RSP] && room_rsp;
    elig[SRC_LNK_DAT] = i_src_vld[SRC_LNK_DAT] && room_rsp;
    elig[SRC_OTRK_TO] = i_src_vld[SRC_OTRK_TO] && room_rsp;
    elig[SRC_ITRK_TO] = i_src_vld[SRC_ITRK_TO] && room_rsp;
    elig[SRC_OTRK_PL] = i_src_vld[SRC_OTRK_PL] && room_rsp;
    elig[SRC_ITRK_PL] = i_src_vld[SRC_ITRK_PL] && room_rsp;
  end

  // ---------------------------------------------------------------------------
  // Class arbitration
  // ---------------------------------------------------------------------------

  logic    [         7:0] rsp_req;
  logic    [         7:0] snp_req;
  logic    [         7:0] req_req;
  logic    [         7:0] rsp_gnt;
  logic    [         7:0] snp_gnt;
  logic    [         7:0] req_gnt;
  logic    [         2:0] rsp_last_r;
  logic    [         2:0] snp_last_r;
  logic    [         2:0] req_last_r;
  logic    [STARVE_W-1:0] snp_lost_r;
  logic    [STARVE_W-1:0] req_lost_r;
  logic                   snp_starved;
  logic                   req_starved;
  rw_cls_e                win_cls;
  logic    [   N_SRC-1:0] gnt;

  assign rsp_req = {
    elig[SRC_ITRK_PL],
    elig[SRC_OTRK_PL],
    elig[SRC_ITRK_TO],
    elig[SRC_OTRK_TO],
    elig[SRC_LNK_DAT],
    elig[SRC_LNK_RSP],
    elig[SRC_FAB_DAT],
    elig[SRC_FAB_RSP]
  };
  assign snp_req = {5'd0, elig[SRC_WAKE_SNP], elig[SRC_LNK_SNP], elig[SRC_FAB_SNP]};
  assign req_req = {5'd0, elig[SRC_WAKE_REQ], elig[SRC_LNK_REQ], elig[SRC_FAB_REQ]};

  assign rsp_gnt = rr_pick(rsp_req, rsp_last_r);
  assign snp_gnt = rr_pick(snp_req, snp_last_r);
  assign req_gnt = rr_pick(req_req, req_last_r);

  assign snp_starved = (snp_lost_r >= STARVE_W'(STARVE_LIMIT)) && (|snp_req);
  assign req_starved = (req_lost_r >= STARVE_W'(STARVE_LIMIT)) && (|req_req);

  // A starved snoop goes first, so it waits at most STARVE_LIMIT selections
  // and a starved request at most one more
  always_comb begin
    if (snp_starved) begin
      win_cls = CLS_SNP;
    end else if (req_starved) begin
      win_cls = CLS_REQ;
    end else if (|rsp_req) begin
      win_cls = CLS_RSP;
    end else if (|snp_req) begin
      win_cls = CLS_SNP;
    end else begin
      win_cls = CLS_REQ;
    end
  end

  always_comb begin
    gnt = '0;
    case (win_cls)
      CLS_RSP: begin
        gnt[SRC_FAB_RSP] = rsp_gnt[0];
        gnt[SRC_FAB_DAT] = rsp_gnt[1];
        gnt[SRC_LNK_RSP] = rsp_gnt[2];
        gnt[SRC_LNK_DAT] = rsp_gnt[3];
        gnt[SRC_OTRK_TO] = rsp_gnt[4];
        gnt[SRC_ITRK_TO] = rsp_gnt[5];
        gnt[SRC_OTRK_PL] = rsp_gnt[6];
        gnt[SRC_ITRK_PL] = rsp_gnt[7];
      end
      CLS_SNP: begin
        gnt[SRC_FAB_SNP]  = snp_gnt[0];
        gnt[SRC_LNK_SNP]  = snp_gnt[1];
        gnt[SRC_WAKE_SNP] = snp_gnt[2];
      end
      default: begin
        gnt[SRC_FAB_REQ]  = req_gnt[0];
        gnt[SRC_LNK_REQ]  = req_gnt[1];
        gnt[SRC_WAKE_REQ] = req_gnt[2];
      end
    endcase
  end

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
  // compares of every stage off the read address and enable.
  assign o_pick_vld = i_en && (|gnt);
  assign o_cand_vld = o_pick_vld && !i_rel_block;
  assign o_take     = o_cand_vld && i_lkp_ready;
  assign o_src_pop  = o_take ? gnt : '0;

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
  // the pick's tracker ID and its range compare.
  logic [N_SRC-1:0] src_otrk;
  logic [N_SRC-1:0] src_itrk;

  always_comb begin
    o_pick_addr = '0;
    o_pick_trk  = '0;
    src_otrk    = '0;
    src_itrk    = '0;
    for (int s = 0; s < N_SRC; s++) begin
      if (src_is_new(rw_pe_src_e'(s))) begin
        o_pick_addr |= gnt[s] ? i_src_evt[s].addr : '0;
      end else begin
        o_pick_trk |= gnt[s] ? i_src_evt[s].trk : '0;
        src_otrk[s] = trk_in_otrk(i_src_evt[s].trk);
        src_itrk[s] = trk_in_itrk(i_src_evt[s].trk);
      end
    end
  end

  assign o_pick_otrk = |(gnt & src_otrk);
  assign o_pick_itrk = |(gnt & src_itrk);

  // ---------------------------------------------------------------------------
  // Preallocation
  // ---------------------------------------------------------------------------

  always_comb begin
    o_trk_alloc = '0;
    if (o_take && o_cand.is_new) begin
      o_trk_alloc[o_cand.kind] = 1'b1;
    end
  end

  assign o_slot_alloc_vld = o_take && o_cand.is_new;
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
      case (win_cls)
        CLS_RSP: rsp_last_r <= onehot_idx(rsp_gnt);
        CLS_SNP: snp_last_r <= onehot_idx(snp_gnt);
        default: req_last_r <= onehot_idx(req_gnt);
      endcase

      if (win_cls == CLS_SNP || !(|snp_req)) begin
        snp_lost_r <= '0;
      end else if (snp_lost_r < STARVE_W'(STARVE_LIMIT)) begin
        snp_lost_r <= snp_lost_r + 1'b1;
      end

      if (win_cls == CLS_REQ || !(|req_req)) begin
        req_lost_r <= '0;
      end else if (req_lost_r < STARVE_W'(STARVE_LIMIT)) begin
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
