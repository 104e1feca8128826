// =============================================================================
// rw_lnk_if.sv
// Link flit packing, unpacking and receive queues
// =============================================================================

module rw_lnk_if
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_peer_lost,

  // ---------------------------------------------------------------------------
  // Link transmit lanes
  // ---------------------------------------------------------------------------
  output logic                o_tx_hdr_vld,
  output rw_hflit_t           o_tx_hdr,
  input  logic                i_tx_hdr_rdy,
  output logic                o_tx_dat_vld,
  output logic [FLIT_W-1:0]   o_tx_dat,
  output rw_dtag_t            o_tx_dtag,
  input  logic                i_tx_dat_rdy,

  // ---------------------------------------------------------------------------
  // Link receive lanes
  // ---------------------------------------------------------------------------
  input  logic                i_rx_hdr_vld,
  input  rw_hflit_t           i_rx_hdr,
  input  logic                i_rx_dat_vld,
  input  logic [FLIT_W-1:0]   i_rx_dat,
  input  rw_dtag_t            i_rx_dtag,

  // ---------------------------------------------------------------------------
  // Headers offered by the VC arbiter, one per VC
  // ---------------------------------------------------------------------------
  input  logic [3:0]          i_pk_vld,
  input  rw_omsg_t [3:0]      i_pk_msg,
  output logic                o_pk_rdy,
  output logic                o_crd_vld,
  output rw_lcrd_t            o_crd,

  // ---------------------------------------------------------------------------
  // Engine event sources
  // ---------------------------------------------------------------------------
  output logic                o_req_vld,
  output rw_evt_t             o_req_evt,
  input  logic                i_req_pop,
  output logic                o_snp_vld,
  output rw_evt_t             o_snp_evt,
  input  logic                i_snp_pop,
  output logic                o_rsp_vld,
  output rw_evt_t             o_rsp_evt,
  input  logic                i_rsp_pop,
  output logic                o_dat_vld,
  output rw_evt_t             o_dat_evt,
  input  logic                i_dat_pop,

  // Response-arrived flag for the target tracker
  output logic [1:0]          o_arr_vld,
  output rw_trk_t [1:0]       o_arr_trk,

  // Fast release after transmission
  output logic                o_rel_vld,
  output rw_rel_t             o_rel,
  input  logic                i_rel_pop,

  // ---------------------------------------------------------------------------
  // Data buffer
  // ---------------------------------------------------------------------------
  output logic                o_dbw_vld,
  output rw_slot_t            o_dbw_slot,
  output logic                o_dbw_beat,
  output rw_beat_t            o_dbw_data,
  output logic                o_dbr_vld,
  output rw_slot_t            o_dbr_slot,
  output logic                o_dbr_free,
  input  logic                i_dbr_gnt,
  input  logic                i_dbr_dvld,
  input  logic                i_dbr_beat,
  input  rw_beat_t            i_dbr_data
);

endmodule
