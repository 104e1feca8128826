// =============================================================================
// rw_tb_cover.sv
// Test plan cover points, bound into every bridge
// =============================================================================

module rw_tb_cover
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Retired transitions
  input logic     i_trc_vld,
  input rw_tidx_t i_trc_tidx,
  input logic     i_trc_bad_row,
  input logic     i_trc_frel,
  input rw_trk_t  i_trc_trk,
  input rw_trk_t  i_trc_holder,
  input logic     i_trc_holder_vld,
  input logic     i_trc_row_vld,
  input logic     i_trc_park,
  input logic     i_trc_resend,

  // Trackers and event sources
  input logic      [N_TRK-1:0] i_trk_vld,
  input rw_state_t [N_TRK-1:0] i_trk_state,
  input logic                  i_otrk_avail,
  input logic                  i_itrk_avail,
  input logic                  i_itrk_slots,
  input logic                  i_fab_snp_pop,
  input logic                  i_lnk_snp_vld,
  input logic                  i_lnk_snp_pop,
  input logic                  i_lnk_req_pop,
  input logic                  i_esc_home,

  // Table window and quiesce
  input logic       i_tbl_we,
  input logic [1:0] i_qsc_step,

  // Engine and link decisions
  input logic i_lkp_adv,
  input logic i_lkp_drop,
  input logic i_lkp_realloc,
  input logic i_park_arr,
  input logic i_no_way,
  input logic i_rel_block,
  input logic i_park_vld,
  input logic i_snp_held
);

  // ---------------------------------------------------------------------------
  // Tracker states
  // ---------------------------------------------------------------------------

  // Home proxy
  localparam rw_state_t H_IDLE = 4'd0;
  localparam rw_state_t H_RD = 4'd1;
  localparam rw_state_t H_RU_S = 4'd6;
  localparam rw_state_t H_RU_D = 4'd7;
  localparam rw_state_t H_WB = 4'd11;
  localparam rw_state_t H_WBL = 4'd13;
  localparam rw_state_t H_DONE = 4'd14;

  // Agent proxy
  localparam rw_state_t A_IDLE = 4'd0;
  localparam rw_state_t A_RD = 4'd1;
  localparam rw_state_t A_RD_VX = 4'd3;
  localparam rw_state_t A_RD_V = 4'd5;
  localparam rw_state_t A_GR_X = 4'd7;
  localparam rw_state_t A_DV = 4'd8;
  localparam rw_state_t A_DV2 = 4'd11;

  // Back-invalidations the snoop-to-peer entries could hold at once
  localparam int VICTIM_ENTRIES = N_SNP_OUT;

  // Last code of the local snoops, SnpUnique on an exclusive filter entry
  localparam rw_ecode_e SNPU_LAST = rw_ecode_e'(ECODE_W'(EV_A_F_SNPU) + ECODE_W'(FST_E));

  // ---------------------------------------------------------------------------
  // Row of the retired transition
  // ---------------------------------------------------------------------------

  rw_state_t state;
  rw_ecode_e code;
  logic      snoop_in;
  logic      snoop_local;
  logic      victim_state;

  assign state        = i_trc_tidx[TIDX_W-1:ECODE_W];
  assign code         = rw_ecode_e'(i_trc_tidx[ECODE_W-1:0]);

  assign snoop_in     = (code == EV_H_L_SNPS) || (code == EV_H_L_SNPU) || (code == EV_H_L_BINV);
  assign snoop_local  = (code >= EV_A_F_SNPS) && (code <= SNPU_LAST);
  assign victim_state = (state >= A_RD_VX) && (state <= A_DV2) && (state != A_GR_X);

  // ---------------------------------------------------------------------------
  // Victims in flight
  // ---------------------------------------------------------------------------

  int victims;

  always_comb begin
    victims = 0;
    for (int t = ITRK_BASE; t < SNP_OUT_BASE; t++) begin
      if (i_trk_vld[t] && (i_trk_state[t] >= A_RD_VX) && (i_trk_state[t] <= A_DV2)) begin
        victims++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Peer snoops parked on a holder, and pending not-held resends
  // ---------------------------------------------------------------------------

  // A peer snoop retired without a transition, or on a parking row, is parked
  // on its holder until its own next record. An OwnedLocal taken in H_RU_S
  // with a resend leaves the tracker's not-held resend pending until the
  // tracker's next record, which is the resend unless a release comes first.
  logic                trc_commit;
  logic                snoop_parks;
  logic                owned_resend;
  logic                snoop_behind_resend;
  logic    [N_TRK-1:0] park_vld_r;
  rw_trk_t [N_TRK-1:0] park_on_r;
  logic    [N_TRK-1:0] resend_vld_r;

  assign trc_commit = i_trc_vld && !i_trc_frel;

  assign snoop_parks = trc_commit && snoop_in && i_trc_holder_vld && !i_trc_bad_row &&
      (!i_trc_row_vld || i_trc_park);

  assign owned_resend = trc_commit && (state == H_RU_S) && (code == EV_H_L_OWNED) &&
      i_trc_resend;

  assign snoop_behind_resend = trc_commit && snoop_in && i_trc_holder_vld &&
      park_vld_r[i_trc_trk] && (park_on_r[i_trc_trk] == i_trc_holder) &&
      resend_vld_r[i_trc_holder];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_vld_r   <= '0;
      resend_vld_r <= '0;
    end else if (trc_commit) begin
      park_vld_r[i_trc_trk]   <= snoop_parks;
      resend_vld_r[i_trc_trk] <= owned_resend;
    end
  end

  // Park targets, read only under park_vld_r
  always_ff @(posedge i_clk) begin
    if (snoop_parks) begin
      park_on_r[i_trc_trk] <= i_trc_holder;
    end
  end

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------

  c_wb_cross_snoop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trc_vld && (state == H_WBL) && snoop_in);

  c_evict_upgrade :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trc_vld && (state == H_RU_S) && (code == EV_H_L_BINV));

  c_otrk_full_snoop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_otrk_avail && (i_fab_snp_pop || i_lnk_snp_pop));

  // An inbound request holds two slots, so the slots run out before the
  // inbound trackers do at either size
  c_itrk_full_snoop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_itrk_avail || !i_itrk_slots) && (i_fab_snp_pop || i_lnk_snp_pop));

  c_reload_quiesced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tbl_we && (i_qsc_step == 2'd3));

  // The parked snoop runs while its holder's not-held resend is pending
  c_owned_resend_park :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) snoop_behind_resend);

  c_timeout_poison :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trc_vld && (code == EV_H_TIMEOUT) &&
    ((state == H_RD) || (state == H_RU_S) || (state == H_RU_D)));

  // ---------------------------------------------------------------------------
  // Design review rows
  // ---------------------------------------------------------------------------

  c_dr1_upgrade :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trc_vld && (state == H_IDLE) && (code == EV_H_F_CLU));

  c_dr2_snoop_behind_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_adv && i_park_arr);

  c_dr3_unique_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trc_vld && (state == A_IDLE) && (code == rw_ecode_e'(ECODE_W'(EV_A_L_RDU) + ECODE_W'(FST_O))));

  c_dr4_victim_snoop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trc_vld && victim_state && snoop_local);

  c_dr5_escalated_link_req :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_esc_home && i_lnk_req_pop);

  c_dr6_no_way :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_adv && i_no_way);

  c_dr7_late_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trc_vld && (state == H_DONE) && ((code == EV_H_L_COMPDATA) || (code == EV_H_L_COMP)));

  c_dr8_step2_link_snoop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_qsc_step == 2'd2) && i_lnk_snp_pop);

  c_dr8_step3_snoop_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_qsc_step == 2'd3) && i_lnk_snp_vld);

  c_dr9_peer_lost_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trc_vld && (code == EV_A_PEERLOST) && (state >= A_RD) && (state <= A_DV2));

  c_dr10_bad_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trc_vld && i_trc_bad_row);

  c_dr11_victims_beyond_entries :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) victims > VICTIM_ENTRIES);

  c_dr17_snoop_behind_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_held);

  c_dr19_release_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_block);

  // A held wake, resend, timeout or peer-lost event retires without a
  // transition because its tracker went to a new event in the skid entry
  c_dr34_realloc_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_drop && i_lkp_realloc);

  c_sr1_victim_dirty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trc_vld && ((state == A_RD_V) || (state == A_DV)) && (code == EV_A_L_SNPRSPDATA));

  c_sr2_wb_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trc_vld && (state == H_WB) && (code == EV_H_F_WRDATA_O));

  c_sr3_parked_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_park_vld);

  c_sr4_resend :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trc_vld && (code == EV_H_RESEND));

endmodule

bind rw_ccb rw_tb_cover u_cover (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_trc_vld       (eng_trc_vld),
  .i_trc_tidx      (eng_trc.tidx),
  .i_trc_bad_row   (eng_trc.bad_row),
  .i_trc_frel      (eng_trc.frel),
  .i_trc_trk       (eng_trc.trk),
  .i_trc_holder    (eng_trc.holder),
  .i_trc_holder_vld(eng_trc.holder_vld),
  .i_trc_row_vld   (eng_trc.tent.vld),
  .i_trc_park      (eng_trc.tent.t_park),
  .i_trc_resend    (eng_trc.tent.resend),
  .i_trk_vld       (trk_vld),
  .i_trk_state     (trk_state),
  .i_otrk_avail    (trk_avail[KIND_OTRK]),
  .i_itrk_avail    (trk_avail[KIND_ITRK]),
  .i_itrk_slots    (slot_avail2[KIND_ITRK]),
  .i_fab_snp_pop   (fab_snp_pop),
  .i_lnk_snp_vld   (lnk_snp_vld),
  .i_lnk_snp_pop   (lnk_snp_pop),
  .i_lnk_req_pop   (lnk_req_pop),
  .i_esc_home      (otrk_esc),
  .i_tbl_we        (tbl_we),
  .i_qsc_step      (qsc_step),
  .i_lkp_adv       (u_pe.u_lkp.o_adv),
  .i_lkp_drop      (u_pe.u_lkp.drop),
  .i_lkp_realloc   (u_pe.u_lkp.realloc),
  .i_park_arr      (u_pe.u_lkp.i_sf_hit && u_pe.u_lkp.i_sf_hit_ent.pend ?
                    (u_pe.u_lkp.owner_park ? u_pe.u_lkp.g_sf[3].park_arr :
                                             u_pe.u_lkp.g_sf[2].park_arr) :
                    (u_pe.u_lkp.i_sf_hit ? u_pe.u_lkp.g_sf[1].park_arr :
                                           u_pe.u_lkp.g_sf[0].park_arr)),
  .i_no_way        (u_pe.u_lkp.i_sf_hit ? u_pe.u_lkp.g_sf[1].no_way : u_pe.u_lkp.g_sf[0].no_way),
  .i_rel_block     (u_pe.u_rel.o_block),
  .i_park_vld      (park_vld),
  .i_snp_held      (u_vca.q_vld[VC_SNP] && !u_vca.snp_clear)
);
