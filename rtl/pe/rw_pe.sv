// =============================================================================
// rw_pe.sv
// Protocol engine, five-stage table-driven pipeline
// =============================================================================

module rw_pe
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // ---------------------------------------------------------------------------
  // Configuration and mode
  // ---------------------------------------------------------------------------
  input  rw_node_t       i_node_id,
  input  logic           i_en,
  input  logic     [1:0] i_qsc_step,
  input  logic           i_peer_lost,
  input  logic           i_lnk_up,
  input  logic           i_peer_absent,
  input  logic           i_esc_home,
  input  logic           i_esc_agent,
  output logic           o_busy,

  // ---------------------------------------------------------------------------
  // Event sources: fabric request, snoop, response, data
  // ---------------------------------------------------------------------------
  input  logic    i_fab_req_vld,
  input  rw_evt_t i_fab_req_evt,
  output logic    o_fab_req_pop,
  input  logic    i_fab_snp_vld,
  input  rw_evt_t i_fab_snp_evt,
  output logic    o_fab_snp_pop,
  input  logic    i_fab_rsp_vld,
  input  rw_evt_t i_fab_rsp_evt,
  output logic    o_fab_rsp_pop,
  input  logic    i_fab_dat_vld,
  input  rw_evt_t i_fab_dat_evt,
  output logic    o_fab_dat_pop,

  // ---------------------------------------------------------------------------
  // Event sources: link request, snoop, response, data header
  // ---------------------------------------------------------------------------
  input  logic    i_lnk_req_vld,
  input  rw_evt_t i_lnk_req_evt,
  output logic    o_lnk_req_pop,
  input  logic    i_lnk_snp_vld,
  input  rw_evt_t i_lnk_snp_evt,
  output logic    o_lnk_snp_pop,
  input  logic    i_lnk_rsp_vld,
  input  rw_evt_t i_lnk_rsp_evt,
  output logic    o_lnk_rsp_pop,
  input  logic    i_lnk_dat_vld,
  input  rw_evt_t i_lnk_dat_evt,
  output logic    o_lnk_dat_pop,

  // ---------------------------------------------------------------------------
  // Internal event sources
  // ---------------------------------------------------------------------------
  input  logic    i_wake_snp_vld,
  input  rw_trk_t i_wake_snp_trk,
  output logic    o_wake_snp_pop,
  input  logic    i_wake_req_vld,
  input  rw_trk_t i_wake_req_trk,
  input  logic    i_wake_req_resend,
  input  logic    i_wake_req_moved,
  output logic    o_wake_req_pop,
  input  logic    i_otrk_to_vld,
  input  rw_trk_t i_otrk_to_trk,
  input  rw_epoch_t i_otrk_to_epoch,
  output logic    o_otrk_to_pop,
  input  logic    i_itrk_to_vld,
  input  rw_trk_t i_itrk_to_trk,
  input  rw_epoch_t i_itrk_to_epoch,
  output logic    o_itrk_to_pop,
  input  logic    i_otrk_pl_vld,
  input  rw_trk_t i_otrk_pl_trk,
  output logic    o_otrk_pl_pop,
  input  logic    i_itrk_pl_vld,
  input  rw_trk_t i_itrk_pl_trk,
  output logic    o_itrk_pl_pop,

  // ---------------------------------------------------------------------------
  // Fast release after link transmission
  // ---------------------------------------------------------------------------
  input  logic     i_lrel_vld,
  input  rw_rel_t  i_lrel,
  output logic     o_lrel_pop,
  output logic     o_park_vld,
  output rw_node_t o_park_node,
  output rw_fid_t  o_park_id,
  input  logic     i_park_rdy,

  // ---------------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------------
  input  logic        [N_TRK-1:0] i_trk_vld,
  input  rw_state_t   [N_TRK-1:0] i_trk_state,
  input  logic        [N_TRK-1:0] i_trk_rsp_arr,
  input  rw_frel_e    [N_TRK-1:0] i_trk_frel,
  input  logic        [      3:0] i_trk_avail,
  input  rw_trk_t     [      3:0] i_trk_free_id,
  output logic        [      3:0] o_trk_alloc,
  output logic                    o_trk_rd_vld,
  output rw_trk_t                 o_trk_rd_trk,
  output logic                    o_otrk_rd_vld,
  output logic                    o_itrk_rd_vld,
  output logic                    o_trk_rd_to,
  output rw_trk_t                 o_trk_rd_to_trk,
  output logic                    o_otrk_rd_offer,
  output logic                    o_itrk_rd_offer,
  input  rw_trk_ent_t             i_trk_rd_ent,
  input  rw_epoch_t               i_trk_rd_epoch,
  output logic                    o_trk_wr_vld,
  output rw_trk_t                 o_trk_wr_trk,
  output rw_trk_ent_t             o_trk_wr_ent,
  output logic                    o_trk_st_vld,
  output rw_trk_t                 o_trk_st_trk,
  output rw_state_t               o_trk_st_state,
  output rw_frel_e                o_trk_st_frel,
  output logic                    o_trk_free_vld,
  output rw_trk_t                 o_trk_free_trk,
  output logic                    o_trk_ret_vld,
  output rw_trk_t                 o_trk_ret_trk,
  output logic                    o_arr_clr_vld,
  output rw_trk_t                 o_arr_clr_trk,
  output logic                    o_trk_frel_vld,
  output rw_trk_t                 o_trk_frel_trk,

  // ---------------------------------------------------------------------------
  // Conflict unit
  // ---------------------------------------------------------------------------
  output logic     o_cmp_vld,
  output rw_addr_t o_cmp_addr,
  input  logic     i_cmp_hit,
  input  rw_trk_t  i_cmp_holder,
  input  logic     i_cmp_woke,
  input  logic     i_cmp_stale,
  input  logic     i_cmp_handoff,
  output logic     o_cfl_vld,
  output rw_trk_t  o_cfl_trk,
  output rw_addr_t o_cfl_addr,
  output logic     o_cfl_ins,
  output logic     o_cfl_ins_holder,
  output logic     o_cfl_wait,
  output logic     o_cfl_park,
  output logic     o_cfl_park_line,
  output logic     o_cfl_park_run,
  output rw_trk_t  o_cfl_on_trk,
  output logic     o_cfl_rel,
  output logic     o_cfl_wkp,
  output logic     o_cfl_resend,
  output logic     o_cfl_moved,
  output logic     o_cfl_claim,
  input  logic     [N_TRK-1:0] i_lock_hold,
  output logic     o_cfl_frel_vld,
  output rw_trk_t  o_cfl_frel_trk,
  input  logic     i_cfl_busy,

  // ---------------------------------------------------------------------------
  // Snoop filter
  // ---------------------------------------------------------------------------
  output logic      o_sf_rd_vld,
  output rw_addr_t  o_sf_rd_addr,
  input  logic      i_sf_rd_rdy,
  input  logic      i_sf_hit,
  input  rw_way_t   i_sf_hit_way,
  input  rw_sfway_t i_sf_hit_ent,
  input  logic      i_sf_alloc_ok,
  input  rw_way_t   i_sf_alloc_way,
  input  logic      i_sf_alloc_vic,
  input  rw_sfway_t i_sf_alloc_ent,
  output logic      o_sf_wr_vld,
  output rw_set_t   o_sf_wr_set,
  output rw_way_t   o_sf_wr_way,
  output rw_sfway_t o_sf_wr_ent,

  // ---------------------------------------------------------------------------
  // Data buffer slots
  // ---------------------------------------------------------------------------
  input  logic     [3:0] i_slot_avail1,
  input  logic     [3:0] i_slot_avail2,
  input  rw_slot_t [1:0] i_slot_free_id,
  output logic           o_slot_alloc_vld,
  output rw_kind_e       o_slot_alloc_cls,
  output logic           o_slot_alloc_two,
  output logic     [1:0] o_slot_free_vld,
  output rw_slot_t [1:0] o_slot_free_id,

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------
  output logic     [N_OQ-1:0] o_oq_vld,
  output rw_omsg_t [N_OQ-1:0] o_oq_msg,
  input  logic     [N_OQ-1:0] i_oq_afull,

  // ---------------------------------------------------------------------------
  // Trace, verification build only
  // ---------------------------------------------------------------------------
`ifdef RW_TRACE
  output logic    o_trc_vld,
  output rw_trc_t o_trc,
`endif

  // ---------------------------------------------------------------------------
  // Table window and error log
  // ---------------------------------------------------------------------------
  input  logic                  i_tbl_we,
  input  logic     [TIDX_W-1:0] i_tbl_waddr,
  input  logic     [ TBL_W-1:0] i_tbl_wdata,
  input  logic                  i_tbl_re,
  input  logic     [TIDX_W-1:0] i_tbl_raddr,
  output logic     [ TBL_W-1:0] o_tbl_rdata,
  output logic                  o_err_vld,
  output logic     [       3:0] o_err_code,
  output rw_tidx_t              o_err_tidx,
  output rw_trk_t               o_err_trk,
  output rw_addr_t              o_err_addr
);

  import rw_pe_pkg::*;

  // ---------------------------------------------------------------------------
  // Event sources
  // ---------------------------------------------------------------------------

  // The node ID is filled in by the fabric interface, so the engine leaves it
  // unread
  logic unused;
  assign unused = ^i_node_id;

  function automatic rw_evt_t trk_evt(rw_trk_t trk, rw_ecode_e home_code, rw_ecode_e agent_code,
                                      logic wake);
    trk_evt         = '0;
    trk_evt.code    = kind_is_agent(trk_kind(trk)) ? agent_code : home_code;
    trk_evt.wake    = wake;
    trk_evt.trk_vld = 1'b1;
    trk_evt.trk     = trk;
  endfunction

  // A writer whose dirty data a snoop took while its WriteBack waited sends
  // clean WrData, which must not be written back over the newer copy
  function automatic rw_ecode_e wrdata_code(rw_cst_e cst, logic dirty);
    if (!dirty) begin
      wrdata_code = EV_H_F_WRDATA_C;
    end else if (cst == CST_O) begin
      wrdata_code = EV_H_F_WRDATA_O;
    end else begin
      wrdata_code = EV_H_F_WRDATA;
    end
  endfunction

  logic    [N_SRC-1:0] src_vld;
  rw_evt_t [N_SRC-1:0] src_evt;
  logic    [N_SRC-1:0] src_pop;

  always_comb begin
    src_vld               = '0;
    src_vld[SRC_FAB_REQ]  = i_fab_req_vld;
    src_vld[SRC_FAB_SNP]  = i_fab_snp_vld;
    src_vld[SRC_FAB_RSP]  = i_fab_rsp_vld;
    src_vld[SRC_FAB_DAT]  = i_fab_dat_vld;
    src_vld[SRC_LNK_REQ]  = i_lnk_req_vld;
    src_vld[SRC_LNK_SNP]  = i_lnk_snp_vld;
    src_vld[SRC_LNK_RSP]  = i_lnk_rsp_vld;
    src_vld[SRC_LNK_DAT]  = i_lnk_dat_vld;
    src_vld[SRC_WAKE_SNP] = i_wake_snp_vld;
    src_vld[SRC_WAKE_REQ] = i_wake_req_vld;
    src_vld[SRC_OTRK_TO]  = i_otrk_to_vld;
    src_vld[SRC_ITRK_TO]  = i_itrk_to_vld;
    src_vld[SRC_OTRK_PL]  = i_otrk_pl_vld;
    src_vld[SRC_ITRK_PL]  = i_itrk_pl_vld;
  end

  always_comb begin
    src_evt              = '0;
    src_evt[SRC_FAB_REQ] = i_fab_req_evt;
    src_evt[SRC_FAB_SNP] = i_fab_snp_evt;
    src_evt[SRC_FAB_RSP] = i_fab_rsp_evt;
    src_evt[SRC_FAB_DAT] = i_fab_dat_evt;
    if (i_fab_dat_evt.code == EV_H_F_WRDATA) begin
      src_evt[SRC_FAB_DAT].code = wrdata_code(i_fab_dat_evt.cst, i_fab_dat_evt.dirty);
    end
    src_evt[SRC_LNK_REQ]  = i_lnk_req_evt;
    src_evt[SRC_LNK_SNP]  = i_lnk_snp_evt;
    src_evt[SRC_LNK_RSP]  = i_lnk_rsp_evt;
    src_evt[SRC_LNK_DAT]  = i_lnk_dat_evt;
    src_evt[SRC_WAKE_SNP] = trk_evt(i_wake_snp_trk, EV_H_L_SNPS, EV_A_F_SNPS, 1'b1);
    src_evt[SRC_WAKE_REQ] = trk_evt(i_wake_req_trk, EV_H_RESEND, EV_A_RESEND, 1'b1);
    src_evt[SRC_OTRK_TO]  = trk_evt(i_otrk_to_trk, EV_H_TIMEOUT, EV_A_TIMEOUT, 1'b0);
    src_evt[SRC_ITRK_TO]  = trk_evt(i_itrk_to_trk, EV_H_TIMEOUT, EV_A_TIMEOUT, 1'b0);
    src_evt[SRC_OTRK_TO].id = rw_fid_t'(i_otrk_to_epoch);
    src_evt[SRC_ITRK_TO].id = rw_fid_t'(i_itrk_to_epoch);
    src_evt[SRC_OTRK_PL]  = trk_evt(i_otrk_pl_trk, EV_H_PEERLOST, EV_A_PEERLOST, 1'b0);
    src_evt[SRC_ITRK_PL]  = trk_evt(i_itrk_pl_trk, EV_H_PEERLOST, EV_A_PEERLOST, 1'b0);
  end

  // ---------------------------------------------------------------------------
  // Select
  // ---------------------------------------------------------------------------

  logic       rel_block;
  logic       rel_pend;
  logic       rel_claim;
  logic       rel_ack_pop;
  logic       lkp_ready;
  logic       pick_vld;
  logic       pick_new;
  logic       pick_sf;
  logic       pick_to_otrk;
  logic       pick_to_itrk;
  rw_addr_t   pick_addr;
  rw_trk_t    pick_trk;
  logic       pick_otrk;
  logic       pick_itrk;
  logic       cand_vld;
  rw_pe_sel_t cand;
  logic       take;

  rw_pe_sel u_sel (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_en             (i_en),
    .i_qsc_step       (i_qsc_step),
    .i_esc_home       (i_esc_home),
    .i_esc_agent      (i_esc_agent),
    .i_src_vld        (src_vld),
    .i_src_evt        (src_evt),
    .i_wake_req_resend(i_wake_req_resend),
    .i_wake_req_moved (i_wake_req_moved),
    .o_src_pop        (src_pop),
    .i_rel_block      (rel_block),
    .i_rel_claim      (rel_claim),
    .i_trk_avail      (i_trk_avail),
    .i_trk_free_id    (i_trk_free_id),
    .o_trk_alloc      (o_trk_alloc),
    .i_slot_avail1    (i_slot_avail1),
    .i_slot_avail2    (i_slot_avail2),
    .i_slot_free_id   (i_slot_free_id),
    .o_slot_alloc_vld (o_slot_alloc_vld),
    .o_slot_alloc_cls (o_slot_alloc_cls),
    .o_slot_alloc_two (o_slot_alloc_two),
    .i_oq_afull       (i_oq_afull),
    .i_lkp_ready      (lkp_ready),
    .o_pick_vld       (pick_vld),
    .o_pick_new       (pick_new),
    .o_pick_sf        (pick_sf),
    .o_pick_to_otrk   (pick_to_otrk),
    .o_pick_to_itrk   (pick_to_itrk),
    .o_pick_addr      (pick_addr),
    .o_pick_trk       (pick_trk),
    .o_pick_otrk      (pick_otrk),
    .o_pick_itrk      (pick_itrk),
    .o_cand_vld       (cand_vld),
    .o_cand           (cand),
    .o_take           (take)
  );

  assign o_fab_req_pop  = src_pop[SRC_FAB_REQ];
  assign o_fab_snp_pop  = src_pop[SRC_FAB_SNP];
  assign o_fab_rsp_pop  = src_pop[SRC_FAB_RSP] || rel_ack_pop;
  assign o_fab_dat_pop  = src_pop[SRC_FAB_DAT];
  assign o_lnk_req_pop  = src_pop[SRC_LNK_REQ];
  assign o_lnk_snp_pop  = src_pop[SRC_LNK_SNP];
  assign o_lnk_rsp_pop  = src_pop[SRC_LNK_RSP];
  assign o_lnk_dat_pop  = src_pop[SRC_LNK_DAT];
  assign o_wake_snp_pop = src_pop[SRC_WAKE_SNP];
  assign o_wake_req_pop = src_pop[SRC_WAKE_REQ];
  assign o_otrk_to_pop  = src_pop[SRC_OTRK_TO];
  assign o_itrk_to_pop  = src_pop[SRC_ITRK_TO];
  assign o_otrk_pl_pop  = src_pop[SRC_OTRK_PL];
  assign o_itrk_pl_pop  = src_pop[SRC_ITRK_PL];

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------

  rw_pe_tag_t [3:0] older;
  rw_pe_tag_t [1:0] ent_tag;
  logic             lkp_tbl_rd;
  rw_pe_tag_t       tread_tag;
  rw_pe_tag_t       exec_tag;
  rw_pe_tag_t       cmt_tag;
  rw_pe_tag_t       done_tag;
  logic             rel_last_vld;
  rw_trk_t          rel_last_trk;
  logic             lkp_vld;
  logic             lkp_adv;
  rw_tidx_t         lkp_tidx;
  rw_pe_lkp_t       lkp_out;

  assign older = {done_tag, cmt_tag, exec_tag, tread_tag};

  rw_pe_lkp u_lkp (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_peer_lost    (i_peer_lost),
    .i_peer_absent  (i_peer_absent),
    .i_pick_vld     (pick_vld),
    .i_pick_new     (pick_new),
    .i_pick_sf      (pick_sf),
    .i_pick_to_otrk (pick_to_otrk),
    .i_pick_to_itrk (pick_to_itrk),
    .i_pick_addr    (pick_addr),
    .i_pick_trk     (pick_trk),
    .i_pick_otrk    (pick_otrk),
    .i_pick_itrk    (pick_itrk),
    .i_cand_vld     (cand_vld),
    .i_cand         (cand),
    .i_take         (take),
    .o_ready        (lkp_ready),
    .o_cmp_vld      (o_cmp_vld),
    .o_cmp_addr     (o_cmp_addr),
    .i_cmp_hit      (i_cmp_hit),
    .i_cmp_holder   (i_cmp_holder),
    .i_cmp_woke     (i_cmp_woke),
    .i_cmp_stale    (i_cmp_stale),
    .i_cmp_handoff  (i_cmp_handoff),
    .o_trk_rd_vld   (o_trk_rd_vld),
    .o_trk_rd_trk   (o_trk_rd_trk),
    .o_otrk_rd_vld  (o_otrk_rd_vld),
    .o_itrk_rd_vld  (o_itrk_rd_vld),
    .o_trk_rd_to    (o_trk_rd_to),
    .o_trk_rd_to_trk(o_trk_rd_to_trk),
    .o_otrk_rd_offer(o_otrk_rd_offer),
    .o_itrk_rd_offer(o_itrk_rd_offer),
    .i_trk_rd_ent   (i_trk_rd_ent),
    .i_trk_rd_epoch (i_trk_rd_epoch),
    .o_sf_rd_vld    (o_sf_rd_vld),
    .o_sf_rd_addr   (o_sf_rd_addr),
    .i_sf_rd_rdy    (i_sf_rd_rdy),
    .i_sf_hit       (i_sf_hit),
    .i_sf_hit_way   (i_sf_hit_way),
    .i_sf_hit_ent   (i_sf_hit_ent),
    .i_sf_alloc_ok  (i_sf_alloc_ok),
    .i_sf_alloc_way (i_sf_alloc_way),
    .i_sf_alloc_vic (i_sf_alloc_vic),
    .i_sf_alloc_ent (i_sf_alloc_ent),
    .i_trk_vld      (i_trk_vld),
    .i_trk_state    (i_trk_state),
    .i_trk_rsp_arr  (i_trk_rsp_arr),
    .i_lock_hold    (i_lock_hold),
    .i_trk_st_vld   (o_trk_st_vld),
    .i_trk_st_trk   (o_trk_st_trk),
    .i_moved_vld    (o_cfl_vld && o_cfl_moved),
    .i_moved_trk    (o_cfl_trk),
    .i_older        (older),
    .i_rel_last_vld (rel_last_vld),
    .i_rel_last_trk (rel_last_trk),
    .i_rel_now_vld  (o_trk_frel_vld),
    .i_rel_now_trk  (o_trk_frel_trk),
    .i_tbl_re       (i_tbl_re),
    .o_vld          (lkp_vld),
    .o_ent_tag      (ent_tag),
    .o_tbl_rd       (lkp_tbl_rd),
    .o_adv          (lkp_adv),
    .o_tidx         (lkp_tidx),
    .o_out          (lkp_out)
  );

  // ---------------------------------------------------------------------------
  // Transition table
  // ---------------------------------------------------------------------------

  // The window read takes the port, and lookup holds for that cycle. The
  // table is read in every cycle lookup has an event, so that the hold
  // reaches neither the enable nor the table read registers.
  logic [TBL_W-1:0] tbl_rdata;

  rw_ram_1r1w #(
    .DEPTH(TBL_DEPTH),
    .WIDTH(TBL_W),
    .STORE(rw_ram_pkg::STORE_MACRO)
  ) u_tbl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_re   (i_tbl_re || lkp_tbl_rd),
    .i_raddr(i_tbl_re ? i_tbl_raddr : lkp_tidx),
    .o_rdata(tbl_rdata),
    .i_we   (i_tbl_we),
    .i_waddr(i_tbl_waddr),
    .i_wdata(i_tbl_wdata)
  );

  assign o_tbl_rdata = tbl_rdata;

  // ---------------------------------------------------------------------------
  // Table read, execute and commit
  // ---------------------------------------------------------------------------

  logic       exec_cmt_vld;
  rw_pe_cmt_t exec_cmt;
`ifdef RW_TRACE
  rw_pe_trc_t exec_trc;
`endif

  rw_pe_exe u_exe (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_adv      (lkp_adv),
    .i_lkp      (lkp_out),
    .i_tbl_rdata(tbl_rdata),
    .o_tread_tag(tread_tag),
    .o_exec_tag (exec_tag),
    .o_cmt_vld  (exec_cmt_vld),
`ifdef RW_TRACE
    .o_cmt_trc  (exec_trc),
`endif
    .o_cmt      (exec_cmt)
  );

  rw_pe_cmt u_cmt (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cmt_vld       (exec_cmt_vld),
    .i_cmt           (exec_cmt),
    .o_cmt_tag       (cmt_tag),
    .o_done_tag      (done_tag),
    .o_trk_wr_vld    (o_trk_wr_vld),
    .o_trk_wr_trk    (o_trk_wr_trk),
    .o_trk_wr_ent    (o_trk_wr_ent),
    .o_trk_st_vld    (o_trk_st_vld),
    .o_trk_st_trk    (o_trk_st_trk),
    .o_trk_st_state  (o_trk_st_state),
    .o_trk_st_frel   (o_trk_st_frel),
    .o_trk_free_vld  (o_trk_free_vld),
    .o_trk_free_trk  (o_trk_free_trk),
    .o_trk_ret_vld   (o_trk_ret_vld),
    .o_trk_ret_trk   (o_trk_ret_trk),
    .o_arr_clr_vld   (o_arr_clr_vld),
    .o_arr_clr_trk   (o_arr_clr_trk),
    .o_cfl_vld       (o_cfl_vld),
    .o_cfl_trk       (o_cfl_trk),
    .o_cfl_addr      (o_cfl_addr),
    .o_cfl_ins       (o_cfl_ins),
    .o_cfl_ins_holder(o_cfl_ins_holder),
    .o_cfl_wait      (o_cfl_wait),
    .o_cfl_park      (o_cfl_park),
    .o_cfl_park_line (o_cfl_park_line),
    .o_cfl_park_run  (o_cfl_park_run),
    .o_cfl_on_trk    (o_cfl_on_trk),
    .o_cfl_rel       (o_cfl_rel),
    .o_cfl_wkp       (o_cfl_wkp),
    .o_cfl_resend    (o_cfl_resend),
    .o_cfl_moved     (o_cfl_moved),
    .o_cfl_claim     (o_cfl_claim),
    .o_sf_wr_vld     (o_sf_wr_vld),
    .o_sf_wr_set     (o_sf_wr_set),
    .o_sf_wr_way     (o_sf_wr_way),
    .o_sf_wr_ent     (o_sf_wr_ent),
    .o_slot_free_vld (o_slot_free_vld),
    .o_slot_free_id  (o_slot_free_id),
    .o_oq_vld        (o_oq_vld),
    .o_oq_msg        (o_oq_msg),
    .o_err_vld       (o_err_vld),
    .o_err_code      (o_err_code),
    .o_err_tidx      (o_err_tidx),
    .o_err_trk       (o_err_trk),
`ifdef RW_TRACE
    .i_cmt_trc       (exec_trc),
    .i_rel_vld       (o_trk_frel_vld),
    .i_rel_trk       (o_trk_frel_trk),
    .o_trc_vld       (o_trc_vld),
    .o_trc           (o_trc),
`endif
    .o_err_addr      (o_err_addr)
  );

  // ---------------------------------------------------------------------------
  // Fast release
  // ---------------------------------------------------------------------------

  rw_pe_rel u_rel (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_ack_vld     (i_fab_rsp_vld),
    .i_ack_trk_vld (i_fab_rsp_evt.trk_vld),
    .i_ack_trk     (i_fab_rsp_evt.trk),
    .i_ack_code    (i_fab_rsp_evt.code),
    .i_trk_frel    (i_trk_frel),
    .i_ack_popped  (o_fab_rsp_pop),
    .o_ack_claim   (rel_claim),
    .o_ack_pop     (rel_ack_pop),
    .i_st_vld      (o_trk_st_vld),
    .i_st_trk      (o_trk_st_trk),
    .i_free_vld    (o_trk_free_vld),
    .i_free_trk    (o_trk_free_trk),
    .i_lrel_vld    (i_lrel_vld),
    .i_lrel        (i_lrel),
    .o_lrel_pop    (o_lrel_pop),
    .o_park_vld    (o_park_vld),
    .o_park_node   (o_park_node),
    .o_park_id     (o_park_id),
    .i_park_rdy    (i_park_rdy),
    .i_stage       ({cmt_tag, exec_tag, tread_tag, ent_tag}),
    .i_cfl_busy    (i_cfl_busy),
    .o_trk_frel_vld(o_trk_frel_vld),
    .o_trk_frel_trk(o_trk_frel_trk),
    .o_cfl_frel_vld(o_cfl_frel_vld),
    .o_cfl_frel_trk(o_cfl_frel_trk),
    .o_block       (rel_block),
    .o_last_vld    (rel_last_vld),
    .o_last_trk    (rel_last_trk),
    .o_pend        (rel_pend)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign o_busy = lkp_vld || tread_tag.vld || exec_tag.vld || cmt_tag.vld || rel_pend;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The register block closes the peer-absent window on the first link up
  a_peer_absent_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lnk_up |=> !i_peer_absent);

  a_rsp_pop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(src_pop[SRC_FAB_RSP] && rel_ack_pop));

  a_tbl_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_tbl_re && lkp_adv));

  // Commit never writes a tracker that fast release frees in the same cycle
  a_release_vs_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trk_frel_vld |-> !(o_trk_st_vld && (o_trk_st_trk == o_trk_frel_trk)) &&
                       !(o_trk_wr_vld && (o_trk_wr_trk == o_trk_frel_trk)));
`endif

endmodule
