// =============================================================================
// rw_ccb.sv
// Rockwood coherence bridge top level
// =============================================================================

module rw_ccb
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // ---------------------------------------------------------------------------
  // Local fabric, receive
  // ---------------------------------------------------------------------------
  input  logic                 i_fab_rx_req_vld,
  input  rw_fab_req_t          i_fab_rx_req,
  output logic                 o_fab_rx_req_crd,
  input  logic                 i_fab_rx_snp_vld,
  input  rw_fab_snp_t          i_fab_rx_snp,
  output logic                 o_fab_rx_snp_crd,
  input  logic                 i_fab_rx_rsp_vld,
  input  rw_fab_rsp_t          i_fab_rx_rsp,
  output logic                 o_fab_rx_rsp_crd,
  input  logic                 i_fab_rx_dat_vld,
  input  rw_fab_dat_t          i_fab_rx_dat,
  output logic                 o_fab_rx_dat_crd,

  // ---------------------------------------------------------------------------
  // Local fabric, transmit
  // ---------------------------------------------------------------------------
  output logic                 o_fab_tx_req_vld,
  output rw_fab_req_t          o_fab_tx_req,
  input  logic                 i_fab_tx_req_crd,
  output logic                 o_fab_tx_snp_vld,
  output rw_fab_snp_t          o_fab_tx_snp,
  input  logic                 i_fab_tx_snp_crd,
  output logic                 o_fab_tx_rsp_vld,
  output rw_fab_rsp_t          o_fab_tx_rsp,
  input  logic                 i_fab_tx_rsp_crd,
  output logic                 o_fab_tx_dat_vld,
  output rw_fab_dat_t          o_fab_tx_dat,
  input  logic                 i_fab_tx_dat_crd,

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------
  output logic                 o_lnk_tx_hdr_vld,
  output rw_hflit_t            o_lnk_tx_hdr,
  input  logic                 i_lnk_tx_hdr_rdy,
  output logic                 o_lnk_tx_dat_vld,
  output logic [FLIT_W-1:0]    o_lnk_tx_dat,
  output rw_dtag_t             o_lnk_tx_dtag,
  input  logic                 i_lnk_tx_dat_rdy,
  input  logic                 i_lnk_rx_hdr_vld,
  input  rw_hflit_t            i_lnk_rx_hdr,
  input  logic                 i_lnk_rx_dat_vld,
  input  logic [FLIT_W-1:0]    i_lnk_rx_dat,
  input  rw_dtag_t             i_lnk_rx_dtag,
  input  logic                 i_lnk_up,

  // ---------------------------------------------------------------------------
  // APB and interrupt
  // ---------------------------------------------------------------------------
  input  logic                 i_psel,
  input  logic                 i_penable,
  input  logic                 i_pwrite,
  input  logic [11:0]          i_paddr,
  input  logic [31:0]          i_pwdata,
  output logic [31:0]          o_prdata,
  output logic                 o_pready,
  output logic                 o_pslverr,
  output logic                 o_irq

`ifdef RW_TRACE
  ,
  // ---------------------------------------------------------------------------
  // Trace, verification build only
  // ---------------------------------------------------------------------------
  output logic                 o_trc_vld,
  output rw_trc_t              o_trc
`endif
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------

  rw_node_t               node_id;
  logic                   csr_en;
  logic                   eng_en;
  logic [1:0]             qsc_step;
  logic [15:0]            to_epoch;
  logic [3:0]             to_limit;
  logic [3:0]             esc_limit;
  logic                   peer_lost;
  logic                   peer_absent;
  logic                   eng_busy;

  // Event sources
  logic                   fab_req_vld;
  rw_evt_t                fab_req_evt;
  logic                   fab_req_pop;
  logic                   fab_snp_vld;
  rw_evt_t                fab_snp_evt;
  logic                   fab_snp_pop;
  logic                   fab_rsp_vld;
  rw_evt_t                fab_rsp_evt;
  logic                   fab_rsp_pop;
  logic                   fab_dat_vld;
  rw_evt_t                fab_dat_evt;
  logic                   fab_dat_pop;
  logic                   lnk_req_vld;
  rw_evt_t                lnk_req_evt;
  logic                   lnk_req_pop;
  logic                   lnk_snp_vld;
  rw_evt_t                lnk_snp_evt;
  logic                   lnk_snp_pop;
  logic                   lnk_rsp_vld;
  rw_evt_t                lnk_rsp_evt;
  logic                   lnk_rsp_pop;
  logic                   lnk_dat_vld;
  rw_evt_t                lnk_dat_evt;
  logic                   lnk_dat_pop;

  // Wakes, timeouts, peer loss, fast release
  logic                   wake_snp_vld;
  rw_trk_t                wake_snp_trk;
  logic                   wake_snp_pop;
  logic                   wake_req_vld;
  rw_trk_t                wake_req_trk;
  logic                   wake_req_resend;
  logic                   wake_req_moved;
  logic                   wake_req_pop;
  logic                   otrk_to_vld;
  rw_trk_t                otrk_to_trk;
  logic                   otrk_to_pop;
  logic                   itrk_to_vld;
  rw_trk_t                itrk_to_trk;
  logic                   itrk_to_pop;
  logic                   otrk_pl_vld;
  rw_trk_t                otrk_pl_trk;
  logic                   otrk_pl_pop;
  logic                   itrk_pl_vld;
  rw_trk_t                itrk_pl_trk;
  logic                   itrk_pl_pop;
  logic                   otrk_esc;
  logic                   itrk_esc;
  logic                   lrel_vld;
  rw_rel_t                lrel;
  logic                   lrel_pop;
  logic                   park_vld;
  rw_node_t               park_node;
  rw_fid_t                park_id;
  logic                   park_rdy;

  // Trackers
  logic [N_TRK-1:0]       trk_vld;
  rw_state_t [N_TRK-1:0]  trk_state;
  logic [N_TRK-1:0]       trk_rsp_arr;
  rw_frel_e [N_TRK-1:0]   trk_frel;
  logic [3:0]             trk_avail;
  rw_trk_t [3:0]          trk_free_id;
  logic [3:0]             trk_alloc;
  logic                   trk_rd_vld;
  rw_trk_t                trk_rd_trk;
  logic                   otrk_rd_vld;
  logic                   itrk_rd_vld;
  logic                   trk_rd_to;
  rw_trk_t                trk_rd_to_trk;
  logic                   otrk_rd_offer;
  logic                   itrk_rd_offer;
  rw_trk_ent_t            otrk_rd_ent;
  rw_trk_ent_t            itrk_rd_ent;
  rw_trk_ent_t            trk_rd_ent;
  rw_epoch_t              otrk_rd_epoch;
  rw_epoch_t              itrk_rd_epoch;
  rw_epoch_t              trk_rd_epoch;
  rw_epoch_t              otrk_to_epoch;
  rw_epoch_t              itrk_to_epoch;
  rw_kind_e               trk_rd_kind_r;
  logic                   trk_wr_vld;
  rw_trk_t                trk_wr_trk;
  rw_trk_ent_t            trk_wr_ent;
  logic                   trk_st_vld;
  rw_trk_t                trk_st_trk;
  rw_state_t              trk_st_state;
  rw_frel_e               trk_st_frel;
  logic                   trk_free_vld;
  rw_trk_t                trk_free_trk;
  logic                   trk_ret_vld;
  rw_trk_t                trk_ret_trk;
  logic                   trk_frel_vld;
  rw_trk_t                trk_frel_trk;
  logic [1:0]             arr_vld;
  rw_trk_t [1:0]          arr_trk;
  logic                   arr_clr_vld;
  rw_trk_t                arr_clr_trk;
  logic [0:0]             otrk_idle;
  logic [2:0]             itrk_idle;

  // Conflict unit
  logic                   cmp_vld;
  rw_addr_t               cmp_addr;
  logic                   cmp_hit;
  rw_trk_t                cmp_holder;
  logic                   cmp_woke;
  logic                   cmp_stale;
  logic                   cmp_handoff;
  logic                   cfl_vld;
  rw_trk_t                cfl_trk;
  rw_addr_t               cfl_addr;
  logic                   cfl_ins;
  logic                   cfl_ins_holder;
  logic                   cfl_wait;
  logic                   cfl_park;
  logic                   cfl_park_line;
  logic                   cfl_park_run;
  rw_trk_t                cfl_on_trk;
  logic                   cfl_rel;
  logic                   cfl_wkp;
  logic                   cfl_resend;
  logic                   cfl_moved;
  logic                   cfl_claim;
  logic       [N_TRK-1:0] lock_hold;
  logic                   cfl_frel_vld;
  rw_trk_t                cfl_frel_trk;
  logic                   cfl_busy;

  // Snoop filter
  logic                   sf_rd_vld;
  rw_addr_t               sf_rd_addr;
  logic                   sf_rd_rdy;
  logic                   sf_hit;
  rw_way_t                sf_hit_way;
  rw_sfway_t              sf_hit_ent;
  logic                   sf_alloc_ok;
  rw_way_t                sf_alloc_way;
  logic                   sf_alloc_vic;
  rw_sfway_t              sf_alloc_ent;
  logic                   sf_wr_vld;
  rw_set_t                sf_wr_set;
  rw_way_t                sf_wr_way;
  rw_sfway_t              sf_wr_ent;
  logic                   sf_init_busy;

  // Data buffer
  logic [3:0]             slot_avail1;
  logic [3:0]             slot_avail2;
  rw_slot_t [1:0]         slot_free_id;
  logic                   slot_alloc_vld;
  rw_kind_e               slot_alloc_cls;
  logic                   slot_alloc_two;
  logic [1:0]             slot_efree_vld;
  rw_slot_t [1:0]         slot_efree_id;
  logic [SLOT_IDX_W:0]    slot_used;
  logic                   fdbw_vld;
  rw_slot_t               fdbw_slot;
  logic                   fdbw_beat;
  rw_beat_t               fdbw_data;
  logic                   fdbr_vld;
  rw_slot_t               fdbr_slot;
  logic                   fdbr_free;
  logic                   fdbr_gnt;
  logic                   fdbr_dvld;
  logic                   fdbr_beat;
  rw_beat_t               fdbr_data;
  logic                   ldbw_vld;
  rw_slot_t               ldbw_slot;
  logic                   ldbw_beat;
  rw_beat_t               ldbw_data;
  logic                   ldbr_vld;
  rw_slot_t               ldbr_slot;
  logic                   ldbr_beat;
  logic                   ldbr_gnt;
  rw_beat_t               ldbr_data;
  logic                   ldbr_free_vld;
  rw_slot_t               ldbr_free_id;

  // Output queues and link packing
  logic [N_OQ-1:0]        oq_vld;
  rw_omsg_t [N_OQ-1:0]    oq_msg;
  logic [N_OQ-1:0]        oq_afull;
  logic [3:0]             pk_vld;
  rw_omsg_t [3:0]         pk_msg;
  logic                   pk_rdy;
  logic                   lcrd_vld;
  rw_lcrd_t               lcrd;

  // Table window, errors, trace
  logic                   tbl_we;
  logic [TIDX_W-1:0]      tbl_waddr;
  logic [TBL_W-1:0]       tbl_wdata;
  logic                   tbl_re;
  logic [TIDX_W-1:0]      tbl_raddr;
  logic [TBL_W-1:0]       tbl_rdata;
  logic                   err_vld;
  logic [3:0]             err_code;
  rw_tidx_t               err_tidx;
  rw_trk_t                err_trk;
  rw_addr_t               err_addr;
`ifdef RW_TRACE
  logic                   eng_trc_vld;
  rw_trc_t                eng_trc;
`endif

  // ---------------------------------------------------------------------------
  // Glue
  // ---------------------------------------------------------------------------

  // The filter is swept invalid after reset, so nothing is admitted until then
  assign eng_en = csr_en & ~sf_init_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_rd_kind_r <= KIND_OTRK;
    end else if (trk_rd_vld) begin
      trk_rd_kind_r <= trk_kind(trk_rd_trk);
    end
  end

  assign trk_rd_ent = (trk_rd_kind_r == KIND_OTRK) ? otrk_rd_ent : itrk_rd_ent;
  assign trk_rd_epoch = (trk_rd_kind_r == KIND_OTRK) ? otrk_rd_epoch : itrk_rd_epoch;

  // ---------------------------------------------------------------------------
  // Fabric interface
  // ---------------------------------------------------------------------------

  rw_fab_if u_fab_if (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_node_id   (node_id),
    .i_rx_req_vld(i_fab_rx_req_vld),
    .i_rx_req    (i_fab_rx_req),
    .o_rx_req_crd(o_fab_rx_req_crd),
    .i_rx_snp_vld(i_fab_rx_snp_vld),
    .i_rx_snp    (i_fab_rx_snp),
    .o_rx_snp_crd(o_fab_rx_snp_crd),
    .i_rx_rsp_vld(i_fab_rx_rsp_vld),
    .i_rx_rsp    (i_fab_rx_rsp),
    .o_rx_rsp_crd(o_fab_rx_rsp_crd),
    .i_rx_dat_vld(i_fab_rx_dat_vld),
    .i_rx_dat    (i_fab_rx_dat),
    .o_rx_dat_crd(o_fab_rx_dat_crd),
    .o_tx_req_vld(o_fab_tx_req_vld),
    .o_tx_req    (o_fab_tx_req),
    .i_tx_req_crd(i_fab_tx_req_crd),
    .o_tx_snp_vld(o_fab_tx_snp_vld),
    .o_tx_snp    (o_fab_tx_snp),
    .i_tx_snp_crd(i_fab_tx_snp_crd),
    .o_tx_rsp_vld(o_fab_tx_rsp_vld),
    .o_tx_rsp    (o_fab_tx_rsp),
    .i_tx_rsp_crd(i_fab_tx_rsp_crd),
    .o_tx_dat_vld(o_fab_tx_dat_vld),
    .o_tx_dat    (o_fab_tx_dat),
    .i_tx_dat_crd(i_fab_tx_dat_crd),
    .o_req_vld   (fab_req_vld),
    .o_req_evt   (fab_req_evt),
    .i_req_pop   (fab_req_pop),
    .o_snp_vld   (fab_snp_vld),
    .o_snp_evt   (fab_snp_evt),
    .i_snp_pop   (fab_snp_pop),
    .o_rsp_vld   (fab_rsp_vld),
    .o_rsp_evt   (fab_rsp_evt),
    .i_rsp_pop   (fab_rsp_pop),
    .o_dat_vld   (fab_dat_vld),
    .o_dat_evt   (fab_dat_evt),
    .i_dat_pop   (fab_dat_pop),
    .i_oq_vld    (oq_vld[3:0]),
    .i_oq_msg    (oq_msg[3:0]),
    .o_oq_afull  (oq_afull[3:0]),
    .i_park_vld  (park_vld),
    .i_park_node (park_node),
    .i_park_id   (park_id),
    .o_park_rdy  (park_rdy),
    .o_dbw_vld   (fdbw_vld),
    .o_dbw_slot  (fdbw_slot),
    .o_dbw_beat  (fdbw_beat),
    .o_dbw_data  (fdbw_data),
    .o_dbr_vld   (fdbr_vld),
    .o_dbr_slot  (fdbr_slot),
    .o_dbr_free  (fdbr_free),
    .i_dbr_gnt   (fdbr_gnt),
    .i_dbr_dvld  (fdbr_dvld),
    .i_dbr_beat  (fdbr_beat),
    .i_dbr_data  (fdbr_data)
  );

  // ---------------------------------------------------------------------------
  // Link interface and VC arbiter
  // ---------------------------------------------------------------------------

  rw_lnk_if u_lnk_if (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_peer_lost (peer_lost),
    .o_tx_hdr_vld(o_lnk_tx_hdr_vld),
    .o_tx_hdr    (o_lnk_tx_hdr),
    .i_tx_hdr_rdy(i_lnk_tx_hdr_rdy),
    .o_tx_dat_vld(o_lnk_tx_dat_vld),
    .o_tx_dat    (o_lnk_tx_dat),
    .o_tx_dtag   (o_lnk_tx_dtag),
    .i_tx_dat_rdy(i_lnk_tx_dat_rdy),
    .i_rx_hdr_vld(i_lnk_rx_hdr_vld),
    .i_rx_hdr    (i_lnk_rx_hdr),
    .i_rx_dat_vld(i_lnk_rx_dat_vld),
    .i_rx_dat    (i_lnk_rx_dat),
    .i_rx_dtag   (i_lnk_rx_dtag),
    .i_pk_vld    (pk_vld),
    .i_pk_msg    (pk_msg),
    .o_pk_rdy    (pk_rdy),
    .o_crd_vld   (lcrd_vld),
    .o_crd       (lcrd),
    .o_req_vld   (lnk_req_vld),
    .o_req_evt   (lnk_req_evt),
    .i_req_pop   (lnk_req_pop),
    .o_snp_vld   (lnk_snp_vld),
    .o_snp_evt   (lnk_snp_evt),
    .i_snp_pop   (lnk_snp_pop),
    .o_rsp_vld   (lnk_rsp_vld),
    .o_rsp_evt   (lnk_rsp_evt),
    .i_rsp_pop   (lnk_rsp_pop),
    .o_dat_vld   (lnk_dat_vld),
    .o_dat_evt   (lnk_dat_evt),
    .i_dat_pop   (lnk_dat_pop),
    .o_arr_vld   (arr_vld),
    .o_arr_trk   (arr_trk),
    .o_rel_vld   (lrel_vld),
    .o_rel       (lrel),
    .i_rel_pop   (lrel_pop),
    .o_dbw_vld   (ldbw_vld),
    .o_dbw_slot  (ldbw_slot),
    .o_dbw_beat  (ldbw_beat),
    .o_dbw_data  (ldbw_data),
    .o_dbr_vld     (ldbr_vld),
    .o_dbr_slot    (ldbr_slot),
    .o_dbr_beat    (ldbr_beat),
    .i_dbr_gnt     (ldbr_gnt),
    .i_dbr_data    (ldbr_data),
    .o_dbr_free_vld(ldbr_free_vld),
    .o_dbr_free_id (ldbr_free_id)
  );

  rw_vca u_vca (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_peer_lost(peer_lost),
    .i_oq_vld   (oq_vld[7:4]),
    .i_oq_msg   (oq_msg[7:4]),
    .o_oq_afull (oq_afull[7:4]),
    .i_crd_vld  (lcrd_vld),
    .i_crd      (lcrd),
    .o_pk_vld   (pk_vld),
    .o_pk_msg   (pk_msg),
    .i_pk_rdy   (pk_rdy)
  );

  // ---------------------------------------------------------------------------
  // Protocol engine
  // ---------------------------------------------------------------------------

  rw_pe u_pe (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_node_id        (node_id),
    .i_en             (eng_en),
    .i_qsc_step       (qsc_step),
    .i_peer_lost      (peer_lost),
    .i_lnk_up         (i_lnk_up),
    .i_peer_absent    (peer_absent),
    .i_esc_home       (otrk_esc),
    .i_esc_agent      (itrk_esc),
    .o_busy           (eng_busy),
    .i_fab_req_vld    (fab_req_vld),
    .i_fab_req_evt    (fab_req_evt),
    .o_fab_req_pop    (fab_req_pop),
    .i_fab_snp_vld    (fab_snp_vld),
    .i_fab_snp_evt    (fab_snp_evt),
    .o_fab_snp_pop    (fab_snp_pop),
    .i_fab_rsp_vld    (fab_rsp_vld),
    .i_fab_rsp_evt    (fab_rsp_evt),
    .o_fab_rsp_pop    (fab_rsp_pop),
    .i_fab_dat_vld    (fab_dat_vld),
    .i_fab_dat_evt    (fab_dat_evt),
    .o_fab_dat_pop    (fab_dat_pop),
    .i_lnk_req_vld    (lnk_req_vld),
    .i_lnk_req_evt    (lnk_req_evt),
    .o_lnk_req_pop    (lnk_req_pop),
    .i_lnk_snp_vld    (lnk_snp_vld),
    .i_lnk_snp_evt    (lnk_snp_evt),
    .o_lnk_snp_pop    (lnk_snp_pop),
    .i_lnk_rsp_vld    (lnk_rsp_vld),
    .i_lnk_rsp_evt    (lnk_rsp_evt),
    .o_lnk_rsp_pop    (lnk_rsp_pop),
    .i_lnk_dat_vld    (lnk_dat_vld),
    .i_lnk_dat_evt    (lnk_dat_evt),
    .o_lnk_dat_pop    (lnk_dat_pop),
    .i_wake_snp_vld   (wake_snp_vld),
    .i_wake_snp_trk   (wake_snp_trk),
    .o_wake_snp_pop   (wake_snp_pop),
    .i_wake_req_vld   (wake_req_vld),
    .i_wake_req_trk   (wake_req_trk),
    .i_wake_req_resend(wake_req_resend),
    .i_wake_req_moved (wake_req_moved),
    .o_wake_req_pop   (wake_req_pop),
    .i_otrk_to_vld    (otrk_to_vld),
    .i_otrk_to_trk    (otrk_to_trk),
    .i_otrk_to_epoch  (otrk_to_epoch),
    .o_otrk_to_pop    (otrk_to_pop),
    .i_itrk_to_vld    (itrk_to_vld),
    .i_itrk_to_trk    (itrk_to_trk),
    .i_itrk_to_epoch  (itrk_to_epoch),
    .o_itrk_to_pop    (itrk_to_pop),
    .i_otrk_pl_vld    (otrk_pl_vld),
    .i_otrk_pl_trk    (otrk_pl_trk),
    .o_otrk_pl_pop    (otrk_pl_pop),
    .i_itrk_pl_vld    (itrk_pl_vld),
    .i_itrk_pl_trk    (itrk_pl_trk),
    .o_itrk_pl_pop    (itrk_pl_pop),
    .i_lrel_vld       (lrel_vld),
    .i_lrel           (lrel),
    .o_lrel_pop       (lrel_pop),
    .o_park_vld       (park_vld),
    .o_park_node      (park_node),
    .o_park_id        (park_id),
    .i_park_rdy       (park_rdy),
    .i_trk_vld        (trk_vld),
    .i_trk_state      (trk_state),
    .i_trk_rsp_arr    (trk_rsp_arr),
    .i_trk_frel       (trk_frel),
    .i_trk_avail      (trk_avail),
    .i_trk_free_id    (trk_free_id),
    .o_trk_alloc      (trk_alloc),
    .o_trk_rd_vld     (trk_rd_vld),
    .o_trk_rd_trk     (trk_rd_trk),
    .o_otrk_rd_vld    (otrk_rd_vld),
    .o_itrk_rd_vld    (itrk_rd_vld),
    .o_trk_rd_to      (trk_rd_to),
    .o_trk_rd_to_trk  (trk_rd_to_trk),
    .o_otrk_rd_offer  (otrk_rd_offer),
    .o_itrk_rd_offer  (itrk_rd_offer),
    .i_trk_rd_ent     (trk_rd_ent),
    .i_trk_rd_epoch   (trk_rd_epoch),
    .o_trk_wr_vld     (trk_wr_vld),
    .o_trk_wr_trk     (trk_wr_trk),
    .o_trk_wr_ent     (trk_wr_ent),
    .o_trk_st_vld     (trk_st_vld),
    .o_trk_st_trk     (trk_st_trk),
    .o_trk_st_state   (trk_st_state),
    .o_trk_st_frel    (trk_st_frel),
    .o_trk_free_vld   (trk_free_vld),
    .o_trk_free_trk   (trk_free_trk),
    .o_trk_ret_vld    (trk_ret_vld),
    .o_trk_ret_trk    (trk_ret_trk),
    .o_arr_clr_vld    (arr_clr_vld),
    .o_arr_clr_trk    (arr_clr_trk),
    .o_trk_frel_vld   (trk_frel_vld),
    .o_trk_frel_trk   (trk_frel_trk),
    .o_cmp_vld        (cmp_vld),
    .o_cmp_addr       (cmp_addr),
    .i_cmp_hit        (cmp_hit),
    .i_cmp_holder     (cmp_holder),
    .i_cmp_woke       (cmp_woke),
    .i_cmp_stale      (cmp_stale),
    .i_cmp_handoff    (cmp_handoff),
    .o_cfl_vld        (cfl_vld),
    .o_cfl_trk        (cfl_trk),
    .o_cfl_addr       (cfl_addr),
    .o_cfl_ins        (cfl_ins),
    .o_cfl_ins_holder (cfl_ins_holder),
    .o_cfl_wait       (cfl_wait),
    .o_cfl_park       (cfl_park),
    .o_cfl_park_line  (cfl_park_line),
    .o_cfl_park_run   (cfl_park_run),
    .o_cfl_on_trk     (cfl_on_trk),
    .o_cfl_rel        (cfl_rel),
    .o_cfl_wkp        (cfl_wkp),
    .o_cfl_resend     (cfl_resend),
    .o_cfl_moved      (cfl_moved),
    .o_cfl_claim      (cfl_claim),
    .i_lock_hold      (lock_hold),
    .o_cfl_frel_vld   (cfl_frel_vld),
    .o_cfl_frel_trk   (cfl_frel_trk),
    .i_cfl_busy       (cfl_busy),
    .o_sf_rd_vld      (sf_rd_vld),
    .o_sf_rd_addr     (sf_rd_addr),
    .i_sf_rd_rdy      (sf_rd_rdy),
    .i_sf_hit         (sf_hit),
    .i_sf_hit_way     (sf_hit_way),
    .i_sf_hit_ent     (sf_hit_ent),
    .i_sf_alloc_ok    (sf_alloc_ok),
    .i_sf_alloc_way   (sf_alloc_way),
    .i_sf_alloc_vic   (sf_alloc_vic),
    .i_sf_alloc_ent   (sf_alloc_ent),
    .o_sf_wr_vld      (sf_wr_vld),
    .o_sf_wr_set      (sf_wr_set),
    .o_sf_wr_way      (sf_wr_way),
    .o_sf_wr_ent      (sf_wr_ent),
    .i_slot_avail1    (slot_avail1),
    .i_slot_avail2    (slot_avail2),
    .i_slot_free_id   (slot_free_id),
    .o_slot_alloc_vld (slot_alloc_vld),
    .o_slot_alloc_cls (slot_alloc_cls),
    .o_slot_alloc_two (slot_alloc_two),
    .o_slot_free_vld  (slot_efree_vld),
    .o_slot_free_id   (slot_efree_id),
    .o_oq_vld         (oq_vld),
    .o_oq_msg         (oq_msg),
    .i_oq_afull       (oq_afull),
    .i_tbl_we         (tbl_we),
    .i_tbl_waddr      (tbl_waddr),
    .i_tbl_wdata      (tbl_wdata),
    .i_tbl_re         (tbl_re),
    .i_tbl_raddr      (tbl_raddr),
    .o_tbl_rdata      (tbl_rdata),
    .o_err_vld        (err_vld),
    .o_err_code       (err_code),
    .o_err_tidx       (err_tidx),
    .o_err_trk        (err_trk),
`ifdef RW_TRACE
    .o_trc_vld        (eng_trc_vld),
    .o_trc            (eng_trc),
`endif
    .o_err_addr       (err_addr)
  );

  // ---------------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------------

  rw_otrk u_otrk (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_vld        (trk_vld[N_OTRK-1:0]),
    .o_state      (trk_state[N_OTRK-1:0]),
    .o_rsp_arr    (trk_rsp_arr[N_OTRK-1:0]),
    .o_frel       (trk_frel[N_OTRK-1:0]),
    .o_avail      (trk_avail[0:0]),
    .o_free_id    (trk_free_id[0:0]),
    .i_alloc      (trk_alloc[0:0]),
    .i_rd_vld     (otrk_rd_vld),
    .i_rd_trk     (trk_rd_trk),
    .i_rd_to      (trk_rd_to),
    .i_rd_to_trk  (trk_rd_to_trk),
    .i_rd_to_offer(otrk_rd_offer),
    .o_rd_ent     (otrk_rd_ent),
    .o_rd_epoch   (otrk_rd_epoch),
    .i_wr_vld     (trk_wr_vld),
    .i_wr_trk     (trk_wr_trk),
    .i_wr_ent     (trk_wr_ent),
    .i_st_vld     (trk_st_vld),
    .i_st_trk     (trk_st_trk),
    .i_st_state   (trk_st_state),
    .i_st_frel    (trk_st_frel),
    .i_free_vld   (trk_free_vld),
    .i_free_trk   (trk_free_trk),
    .i_ret_vld    (trk_ret_vld),
    .i_ret_trk    (trk_ret_trk),
    .i_frel_vld   (trk_frel_vld),
    .i_frel_trk   (trk_frel_trk),
    .i_arr_vld    (arr_vld),
    .i_arr_trk    (arr_trk),
    .i_arr_clr_vld(arr_clr_vld),
    .i_arr_clr_trk(arr_clr_trk),
    .i_to_epoch   (to_epoch),
    .i_to_limit   (to_limit),
    .i_esc_limit  (esc_limit),
    .o_to_vld     (otrk_to_vld),
    .o_to_trk     (otrk_to_trk),
    .o_to_epoch   (otrk_to_epoch),
    .i_to_pop     (otrk_to_pop),
    .o_esc        (otrk_esc),
    .i_peer_lost  (peer_lost),
    .o_pl_vld     (otrk_pl_vld),
    .o_pl_trk     (otrk_pl_trk),
    .i_pl_pop     (otrk_pl_pop),
    .o_idle       (otrk_idle)
  );

  rw_itrk u_itrk (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_vld        (trk_vld[N_TRK-1:N_OTRK]),
    .o_state      (trk_state[N_TRK-1:N_OTRK]),
    .o_rsp_arr    (trk_rsp_arr[N_TRK-1:N_OTRK]),
    .o_frel       (trk_frel[N_TRK-1:N_OTRK]),
    .o_avail      (trk_avail[3:1]),
    .o_free_id    (trk_free_id[3:1]),
    .i_alloc      (trk_alloc[3:1]),
    .i_rd_vld     (itrk_rd_vld),
    .i_rd_trk     (trk_rd_trk),
    .i_rd_to      (trk_rd_to),
    .i_rd_to_trk  (trk_rd_to_trk),
    .i_rd_to_offer(itrk_rd_offer),
    .o_rd_ent     (itrk_rd_ent),
    .o_rd_epoch   (itrk_rd_epoch),
    .i_wr_vld     (trk_wr_vld),
    .i_wr_trk     (trk_wr_trk),
    .i_wr_ent     (trk_wr_ent),
    .i_st_vld     (trk_st_vld),
    .i_st_trk     (trk_st_trk),
    .i_st_state   (trk_st_state),
    .i_st_frel    (trk_st_frel),
    .i_free_vld   (trk_free_vld),
    .i_free_trk   (trk_free_trk),
    .i_ret_vld    (trk_ret_vld),
    .i_ret_trk    (trk_ret_trk),
    .i_frel_vld   (trk_frel_vld),
    .i_frel_trk   (trk_frel_trk),
    .i_arr_vld    (arr_vld),
    .i_arr_trk    (arr_trk),
    .i_arr_clr_vld(arr_clr_vld),
    .i_arr_clr_trk(arr_clr_trk),
    .i_to_epoch   (to_epoch),
    .i_to_limit   (to_limit),
    .i_esc_limit  (esc_limit),
    .o_to_vld     (itrk_to_vld),
    .o_to_trk     (itrk_to_trk),
    .o_to_epoch   (itrk_to_epoch),
    .i_to_pop     (itrk_to_pop),
    .o_esc        (itrk_esc),
    .i_peer_lost  (peer_lost),
    .o_pl_vld     (itrk_pl_vld),
    .o_pl_trk     (itrk_pl_trk),
    .i_pl_pop     (itrk_pl_pop),
    .o_idle       (itrk_idle)
  );

  // ---------------------------------------------------------------------------
  // Conflict unit
  // ---------------------------------------------------------------------------

  logic oq_room;

  assign oq_room = ~|oq_afull;

  rw_cfl u_cfl (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cmp_vld        (cmp_vld),
    .i_cmp_addr       (cmp_addr),
    .o_cmp_hit        (cmp_hit),
    .o_cmp_holder     (cmp_holder),
    .o_cmp_woke       (cmp_woke),
    .o_cmp_stale      (cmp_stale),
    .o_cmp_handoff    (cmp_handoff),
    .i_op_vld         (cfl_vld),
    .i_op_trk         (cfl_trk),
    .i_op_addr        (cfl_addr),
    .i_op_ins         (cfl_ins),
    .i_op_ins_holder  (cfl_ins_holder),
    .i_op_wait        (cfl_wait),
    .i_op_park        (cfl_park),
    .i_op_park_line   (cfl_park_line),
    .i_op_park_run    (cfl_park_run),
    .i_op_on_trk      (cfl_on_trk),
    .i_op_rel         (cfl_rel),
    .i_op_wkp         (cfl_wkp),
    .i_op_resend      (cfl_resend),
    .i_op_moved       (cfl_moved),
    .i_op_claim       (cfl_claim),
    .i_frel_vld       (cfl_frel_vld),
    .i_frel_trk       (cfl_frel_trk),
    .o_list_busy      (cfl_busy),
    .o_wake_snp_vld   (wake_snp_vld),
    .o_wake_snp_trk   (wake_snp_trk),
    .i_wake_snp_pop   (wake_snp_pop),
    .o_wake_req_vld   (wake_req_vld),
    .o_wake_req_trk   (wake_req_trk),
    .o_wake_req_resend(wake_req_resend),
    .o_wake_req_moved (wake_req_moved),
    .i_wake_req_pop   (wake_req_pop),
    .i_oq_room        (oq_room),
    .o_lock_hold      (lock_hold)
  );

  // ---------------------------------------------------------------------------
  // Snoop filter and data buffer
  // ---------------------------------------------------------------------------

  rw_sf u_sf (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_rd_vld   (sf_rd_vld),
    .i_rd_addr  (sf_rd_addr),
    .o_rd_rdy   (sf_rd_rdy),
    .o_hit      (sf_hit),
    .o_hit_way  (sf_hit_way),
    .o_hit_ent  (sf_hit_ent),
    .o_alloc_ok (sf_alloc_ok),
    .o_alloc_way(sf_alloc_way),
    .o_alloc_vic(sf_alloc_vic),
    .o_alloc_ent(sf_alloc_ent),
    .i_wr_vld   (sf_wr_vld),
    .i_wr_set   (sf_wr_set),
    .i_wr_way   (sf_wr_way),
    .i_wr_ent   (sf_wr_ent),
    .o_init_busy(sf_init_busy)
  );

  rw_dbuf u_dbuf (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .o_avail1   (slot_avail1),
    .o_avail2   (slot_avail2),
    .o_free_id  (slot_free_id),
    .i_alloc_vld(slot_alloc_vld),
    .i_alloc_cls(slot_alloc_cls),
    .i_alloc_two(slot_alloc_two),
    .i_efree_vld(slot_efree_vld),
    .i_efree_id (slot_efree_id),
    .i_fw_vld   (fdbw_vld),
    .i_fw_slot  (fdbw_slot),
    .i_fw_beat  (fdbw_beat),
    .i_fw_data  (fdbw_data),
    .i_lw_vld   (ldbw_vld),
    .i_lw_slot  (ldbw_slot),
    .i_lw_beat  (ldbw_beat),
    .i_lw_data  (ldbw_data),
    .i_fr_vld   (fdbr_vld),
    .i_fr_slot  (fdbr_slot),
    .i_fr_free  (fdbr_free),
    .o_fr_gnt   (fdbr_gnt),
    .o_fr_dvld  (fdbr_dvld),
    .o_fr_beat  (fdbr_beat),
    .o_fr_data  (fdbr_data),
    .i_lr_vld     (ldbr_vld),
    .i_lr_slot    (ldbr_slot),
    .i_lr_beat    (ldbr_beat),
    .o_lr_gnt     (ldbr_gnt),
    .o_lr_data    (ldbr_data),
    .i_lr_free_vld(ldbr_free_vld),
    .i_lr_free_id (ldbr_free_id),
    .o_used     (slot_used)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  rw_csr u_csr (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr),
    .o_irq          (o_irq),
    .o_node_id      (node_id),
    .o_en           (csr_en),
    .o_peer_absent  (peer_absent),
    .o_qsc_step     (qsc_step),
    .o_to_epoch     (to_epoch),
    .o_to_limit     (to_limit),
    .o_esc_limit    (esc_limit),
    .o_tbl_we       (tbl_we),
    .o_tbl_waddr    (tbl_waddr),
    .o_tbl_wdata    (tbl_wdata),
    .o_tbl_re       (tbl_re),
    .o_tbl_raddr    (tbl_raddr),
    .i_tbl_rdata    (tbl_rdata),
    .i_busy         (eng_busy),
    .i_otrk_idle    (otrk_idle[0]),
    .i_itrk_req_idle(itrk_idle[0]),
    .i_itrk_idle    (&itrk_idle),
    .i_sf_init_busy (sf_init_busy),
    .i_slot_used    (slot_used),
    .i_err_vld      (err_vld),
    .i_err_code     (err_code),
    .i_err_tidx     (err_tidx),
    .i_err_trk      (err_trk),
    .i_err_addr     (err_addr),
    .i_to_vld       (otrk_to_pop | itrk_to_pop),
    .i_to_trk       (otrk_to_pop ? otrk_to_trk : itrk_to_trk),
    .i_lnk_up       (i_lnk_up),
    .o_peer_lost    (peer_lost)
  );

  // ---------------------------------------------------------------------------
  // Trace port
  // ---------------------------------------------------------------------------

`ifdef RW_TRACE
  rw_trc u_trc (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_trc_vld(eng_trc_vld),
    .i_trc    (eng_trc),
    .o_trc_vld(o_trc_vld),
    .o_trc    (o_trc)
  );
`endif

endmodule
