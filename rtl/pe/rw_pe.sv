// =============================================================================
// rw_pe.sv
// Protocol engine, five-stage table-driven pipeline
// =============================================================================

module rw_pe
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // ---------------------------------------------------------------------------
  // Configuration and mode
  // ---------------------------------------------------------------------------
  input  rw_node_t                      i_node_id,
  input  logic                          i_en,
  input  logic [1:0]                    i_qsc_step,
  input  logic                          i_peer_lost,
  input  logic                          i_esc_home,
  input  logic                          i_esc_agent,
  output logic                          o_busy,

  // ---------------------------------------------------------------------------
  // Event sources: fabric request, snoop, response, data
  // ---------------------------------------------------------------------------
  input  logic                          i_fab_req_vld,
  input  rw_evt_t                       i_fab_req_evt,
  output logic                          o_fab_req_pop,
  input  logic                          i_fab_snp_vld,
  input  rw_evt_t                       i_fab_snp_evt,
  output logic                          o_fab_snp_pop,
  input  logic                          i_fab_rsp_vld,
  input  rw_evt_t                       i_fab_rsp_evt,
  output logic                          o_fab_rsp_pop,
  input  logic                          i_fab_dat_vld,
  input  rw_evt_t                       i_fab_dat_evt,
  output logic                          o_fab_dat_pop,

  // ---------------------------------------------------------------------------
  // Event sources: link request, snoop, response, data header
  // ---------------------------------------------------------------------------
  input  logic                          i_lnk_req_vld,
  input  rw_evt_t                       i_lnk_req_evt,
  output logic                          o_lnk_req_pop,
  input  logic                          i_lnk_snp_vld,
  input  rw_evt_t                       i_lnk_snp_evt,
  output logic                          o_lnk_snp_pop,
  input  logic                          i_lnk_rsp_vld,
  input  rw_evt_t                       i_lnk_rsp_evt,
  output logic                          o_lnk_rsp_pop,
  input  logic                          i_lnk_dat_vld,
  input  rw_evt_t                       i_lnk_dat_evt,
  output logic                          o_lnk_dat_pop,

  // ---------------------------------------------------------------------------
  // Internal event sources
  // ---------------------------------------------------------------------------
  input  logic                          i_wake_snp_vld,
  input  rw_trk_t                       i_wake_snp_trk,
  output logic                          o_wake_snp_pop,
  input  logic                          i_wake_req_vld,
  input  rw_trk_t                       i_wake_req_trk,
  input  logic                          i_wake_req_resend,
  output logic                          o_wake_req_pop,
  input  logic                          i_otrk_to_vld,
  input  rw_trk_t                       i_otrk_to_trk,
  output logic                          o_otrk_to_pop,
  input  logic                          i_itrk_to_vld,
  input  rw_trk_t                       i_itrk_to_trk,
  output logic                          o_itrk_to_pop,
  input  logic                          i_otrk_pl_vld,
  input  rw_trk_t                       i_otrk_pl_trk,
  output logic                          o_otrk_pl_pop,
  input  logic                          i_itrk_pl_vld,
  input  rw_trk_t                       i_itrk_pl_trk,
  output logic                          o_itrk_pl_pop,

  // ---------------------------------------------------------------------------
  // Fast release after link transmission
  // ---------------------------------------------------------------------------
  input  logic                          i_lrel_vld,
  input  rw_rel_t                       i_lrel,
  output logic                          o_lrel_pop,
  output logic                          o_park_vld,
  output rw_node_t                      o_park_node,
  output rw_fid_t                       o_park_id,
  input  logic                          i_park_rdy,

  // ---------------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------------
  input  logic [N_TRK-1:0]              i_trk_vld,
  input  rw_state_t [N_TRK-1:0]         i_trk_state,
  input  logic [N_TRK-1:0]              i_trk_rsp_arr,
  input  rw_frel_e [N_TRK-1:0]          i_trk_frel,
  input  logic [3:0]                    i_trk_avail,
  input  rw_trk_t [3:0]                 i_trk_free_id,
  output logic [3:0]                    o_trk_alloc,
  output logic                          o_trk_rd_vld,
  output rw_trk_t                       o_trk_rd_trk,
  input  rw_trk_ent_t                   i_trk_rd_ent,
  output logic                          o_trk_wr_vld,
  output rw_trk_t                       o_trk_wr_trk,
  output rw_trk_ent_t                   o_trk_wr_ent,
  output logic                          o_trk_st_vld,
  output rw_trk_t                       o_trk_st_trk,
  output rw_state_t                     o_trk_st_state,
  output rw_frel_e                      o_trk_st_frel,
  output logic                          o_trk_st_arr_clr,
  output logic                          o_trk_free_vld,
  output rw_trk_t                       o_trk_free_trk,
  output logic                          o_trk_ret_vld,
  output rw_trk_t                       o_trk_ret_trk,
  output logic                          o_trk_frel_vld,
  output rw_trk_t                       o_trk_frel_trk,

  // ---------------------------------------------------------------------------
  // Conflict unit
  // ---------------------------------------------------------------------------
  output logic                          o_cmp_vld,
  output rw_addr_t                      o_cmp_addr,
  input  logic                          i_cmp_hit,
  input  rw_trk_t                       i_cmp_holder,
  output logic                          o_cfl_vld,
  output rw_trk_t                       o_cfl_trk,
  output rw_addr_t                      o_cfl_addr,
  output logic                          o_cfl_ins,
  output logic                          o_cfl_ins_holder,
  output logic                          o_cfl_wait,
  output logic                          o_cfl_park,
  output rw_trk_t                       o_cfl_on_trk,
  output logic                          o_cfl_rel,
  output logic                          o_cfl_wkp,
  output logic                          o_cfl_resend,
  output logic                          o_cfl_frel_vld,
  output rw_trk_t                       o_cfl_frel_trk,

  // ---------------------------------------------------------------------------
  // Snoop filter
  // ---------------------------------------------------------------------------
  output logic                          o_sf_rd_vld,
  output rw_addr_t                      o_sf_rd_addr,
  input  logic                          i_sf_rd_rdy,
  input  logic                          i_sf_hit,
  input  rw_way_t                       i_sf_hit_way,
  input  rw_sfway_t                     i_sf_hit_ent,
  input  logic                          i_sf_alloc_ok,
  input  rw_way_t                       i_sf_alloc_way,
  input  logic                          i_sf_alloc_vic,
  input  rw_sfway_t                     i_sf_alloc_ent,
  output logic                          o_sf_wr_vld,
  output rw_set_t                       o_sf_wr_set,
  output rw_way_t                       o_sf_wr_way,
  output rw_sfway_t                     o_sf_wr_ent,

  // ---------------------------------------------------------------------------
  // Data buffer slots
  // ---------------------------------------------------------------------------
  input  logic [3:0]                    i_slot_avail1,
  input  logic [3:0]                    i_slot_avail2,
  input  rw_slot_t [1:0]                i_slot_free_id,
  output logic                          o_slot_alloc_vld,
  output rw_kind_e                      o_slot_alloc_cls,
  output logic                          o_slot_alloc_two,
  output logic [1:0]                    o_slot_free_vld,
  output rw_slot_t [1:0]                o_slot_free_id,

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------
  output logic [N_OQ-1:0]               o_oq_vld,
  output rw_omsg_t [N_OQ-1:0]           o_oq_msg,
  input  logic [N_OQ-1:0]               i_oq_afull,

  // ---------------------------------------------------------------------------
  // Table window and error log
  // ---------------------------------------------------------------------------
  input  logic                          i_tbl_we,
  input  logic [TIDX_W-1:0]             i_tbl_waddr,
  input  logic [TBL_W-1:0]              i_tbl_wdata,
  input  logic                          i_tbl_re,
  input  logic [TIDX_W-1:0]             i_tbl_raddr,
  output logic [TBL_W-1:0]              o_tbl_rdata,
  output logic                          o_err_vld,
  output logic [3:0]                    o_err_code,
  output rw_tidx_t                      o_err_tidx,
  output rw_trk_t                       o_err_trk,
  output rw_addr_t                      o_err_addr,

  // ---------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------
  output logic                          o_trc_vld,
  output rw_trc_t                       o_trc
);

endmodule
